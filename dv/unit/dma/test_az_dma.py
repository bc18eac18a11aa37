# Unit tests of az_dma

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dma_env import (ACQ, CAN_WAIT, DECERR, DUMP, EV_CMD_REJECTED, EV_DUMP_COPY_LOST, EV_EPOCH,
                     EV_LOCK, EV_RING_DISABLED, EV_RING_ERROR, EV_RING_FULL, EVENTS,
                     LOSS_RING_COPY, MEAS, NUM_SOURCES, QUEUE_DEPTH, RECORD_BYTES, SLVERR,
                     SOURCE_ACQ, SOURCE_BSYNC, SOURCE_CORR, SOURCE_DISPATCH, SOURCE_FE,
                     SOURCE_LOOP, SOURCE_START, SOURCE_TIME, Bits, expected_words, DmaEnv,
                     random_acq, random_dump, random_event, random_meas)

CYCLES_PER_100_US = 53196


def expect_records(env, ring, items, first_index=0):
    for offset, item in enumerate(items):
        index = first_index + offset
        got = env.read_record(ring, index)
        want = expected_words(ring, item, index & 0xFFFF)
        assert got == want, (f"ring {ring} record {index}:\n got  {[hex(w) for w in got]}\n"
                             f" want {[hex(w) for w in want]}")


def events_of_type(env, count, event_type):
    return [words for words in env.event_records(count) if (words[0] >> 16) & 0xFF == event_type]


@cocotb.test()
async def test_record_layouts(dut):
    """Every record type lands in memory laid out as the specification says."""
    env = DmaEnv(dut)
    await env.start()
    for ring in range(4):
        await env.enable(ring, size_log2=4)
    rng = random.Random(11)
    dumps = [random_dump(rng) for _ in range(6)]
    meas = [random_meas(rng) for _ in range(6)]
    acqs = [random_acq(rng) for _ in range(3)]
    events = [random_event(rng, EV_LOCK) for _ in range(5)]
    for item in dumps:
        env.send(DUMP, item)
    for item in meas:
        env.send(MEAS, item)
    for item in acqs:
        env.send(ACQ, item)
    for item in events:
        env.events.send(SOURCE_DISPATCH, item)
    for ring, items in ((DUMP, dumps), (MEAS, meas), (ACQ, acqs), (EVENTS, events)):
        await env.wait_index(ring, len(items))
    await env.settle(50)
    for ring, items in ((DUMP, dumps), (MEAS, meas), (ACQ, acqs), (EVENTS, events)):
        expect_records(env, ring, items)
        dut._log.info("ring %d: %d records match the specification's layout", ring, len(items))
    for ring in range(4):
        assert env.status(ring)["write_index"] == len([dumps, meas, acqs, events][ring])
    env.bus.check()


@cocotb.test()
async def test_ring_wrap_and_full(dut):
    """A full ring stalls its own queue, raises RING_FULL once per filling and wraps when read."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(MEAS, size_log2=2)
    await env.enable(ACQ, size_log2=3)
    await env.enable(EVENTS, size_log2=5)
    rng = random.Random(12)
    meas = [random_meas(rng) for _ in range(11)]
    for item in meas:
        env.send(MEAS, item)
    await env.wait_index(MEAS, 4)
    await env.settle(100)
    status = env.status(MEAS)
    assert status["write_index"] == 4 and status["full"] == 1, status
    assert [env.status(r)["full"] for r in range(4)] == [0, 1, 0, 0]
    dut._log.info("measurement ring full after 4 records, queue holds the rest")

    # The full ring does not block another ring
    acqs = [random_acq(rng) for _ in range(5)]
    for item in acqs:
        env.send(ACQ, item)
    await env.wait_index(ACQ, 5)
    assert env.status(MEAS)["write_index"] == 4

    # Consume and let the ring wrap twice
    env.configure(MEAS, read_index=4)
    await env.wait_index(MEAS, 8)
    await env.settle(100)
    assert env.status(MEAS)["full"] == 1
    expect_records(env, MEAS, meas[4:8], first_index=4)
    env.configure(MEAS, read_index=8)
    await env.wait_index(MEAS, 11)
    await env.settle(100)
    assert env.status(MEAS)["full"] == 0
    expect_records(env, MEAS, meas[8:11], first_index=8)
    expect_records(env, ACQ, acqs)

    full_events = events_of_type(env, env.status(EVENTS)["write_index"], EV_RING_FULL)
    rings = [words[1] & 3 for words in full_events]
    assert rings == [MEAS, MEAS], f"RING_FULL events for rings {rings}"
    for words in full_events:
        assert words[2] | words[3] << 32 == env.sample_count
    dut._log.info("RING_FULL raised once per filling: %s", rings)
    env.bus.check()


@cocotb.test()
async def test_acq_entry_sequence(dut):
    """The sequence offered with an acquisition record on entry is the one its record carries,
    with records queued ahead of it, after the ring is disabled and while it is disabled."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(ACQ, size_log2=2)
    rng = random.Random(14)
    offered = []

    async def watch():
        while True:
            await RisingEdge(dut.core_clk_i)
            if Bits.get(dut.acq_valid_i) and Bits.get(dut.acq_ready_o):
                offered.append(Bits.get(dut.acq_seq_o))

    cocotb.start_soon(watch())

    # Fill the ring, so that later records enter behind others in the queue
    acqs = [random_acq(rng) for _ in range(7)]
    for item in acqs:
        env.send(ACQ, item)
    await env.wait_index(ACQ, 4)
    await env.settle(100)
    assert len(offered) == 6, f"{len(offered)} records taken with the ring full"
    expect_records(env, ACQ, acqs[:4])
    env.configure(ACQ, read_index=4)
    await env.wait_index(ACQ, 7)
    await env.settle(50)
    expect_records(env, ACQ, acqs[4:], first_index=4)
    assert offered == list(range(7)), f"offered sequences {offered}"

    # A disabled ring takes records with sequence 0, and enabling it again restarts at 0
    env.configure(ACQ, enable=0)
    await env.settle(10)
    for _ in range(3):
        env.send(ACQ, random_acq(rng))
    await env.settle(50)
    assert offered[7:] == [0, 0, 0], f"sequences offered to a disabled ring {offered[7:]}"
    assert env.status(ACQ)["write_index"] == 7, "write index not kept while disabled"
    await env.enable(ACQ, read_index=0)
    await env.settle(10)
    later = [random_acq(rng) for _ in range(3)]
    for item in later:
        env.send(ACQ, item)
    await env.wait_index(ACQ, 3)
    await env.settle(50)
    expect_records(env, ACQ, later)
    assert offered[10:] == [0, 1, 2], f"sequences after enabling again {offered[10:]}"
    dut._log.info("%d acquisition records offered the sequence their records carry", len(offered))
    env.bus.check()


@cocotb.test()
async def test_dump_copy_dropped(dut):
    """At a full dump ring with a full queue, copies are accepted, dropped and reported."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(DUMP, size_log2=2)
    await env.enable(EVENTS, size_log2=5)
    rng = random.Random(13)
    kept = [random_dump(rng) for _ in range(12)]
    for item in kept:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 4)
    while not env.drivers[DUMP].idle():
        await RisingEdge(dut.core_clk_i)
    await env.settle(50)
    assert env.losses == []

    # Every further copy is taken at once and lost
    dropped = [random_dump(rng) for _ in range(5)]
    start = env.cycle
    for item in dropped:
        env.send(DUMP, item)
    while not env.drivers[DUMP].idle():
        await RisingEdge(dut.core_clk_i)
    assert env.cycle - start <= 2 * len(dropped) + 2, "dump input held while dropping"
    await env.settle(20)
    assert env.losses == [(LOSS_RING_COPY, d["channel"], d["gen"]) for d in dropped], env.losses
    copy_lost = events_of_type(env, env.status(EVENTS)["write_index"], EV_DUMP_COPY_LOST)
    assert len(copy_lost) == 1, f"{len(copy_lost)} DUMP_COPY_LOST events"
    assert copy_lost[0][1] == dropped[0]["gen"] and (copy_lost[0][0] >> 24) == dropped[0]["channel"]

    # Clear ERR_STATUS[5], drain, write a copy, then lose again for a second event
    env.clear_copy_lost()
    env.configure(DUMP, read_index=4)
    await env.wait_index(DUMP, 8)
    expect_records(env, DUMP, kept[4:8], first_index=4)
    env.configure(DUMP, read_index=8)
    await env.wait_index(DUMP, 12)
    expect_records(env, DUMP, kept[8:12], first_index=8)
    env.configure(DUMP, read_index=12)
    more = [random_dump(rng) for _ in range(4 + 8 + 2)]
    for item in more:
        env.send(DUMP, item)
    while not env.drivers[DUMP].idle():
        await RisingEdge(dut.core_clk_i)
    await env.settle(50)
    assert len(env.losses) == 5 + 2
    copy_lost = events_of_type(env, env.status(EVENTS)["write_index"], EV_DUMP_COPY_LOST)
    assert len(copy_lost) == 2, f"{len(copy_lost)} DUMP_COPY_LOST events"
    dut._log.info("%d copies dropped and reported, %d DUMP_COPY_LOST events", len(env.losses),
                  len(copy_lost))
    env.bus.check()


async def error_run(dut, error_ring, resp, error_index, beat):
    env = DmaEnv(dut, memory="error")
    await env.start()
    for ring in range(4):
        await env.enable(ring, size_log2=3, copy_offset=0x400)
    rng = random.Random(14)
    address = (env.cfg[error_ring]["base"] + error_index * RECORD_BYTES[error_ring] + 8 * beat)
    env.memory.write_errors[address] = resp
    items = {DUMP: [random_dump(rng) for _ in range(6)], MEAS: [random_meas(rng) for _ in range(6)]}
    if error_ring == EVENTS:
        items = {EVENTS: [random_event(rng, EV_EPOCH) for _ in range(5)]}
        for item in items[EVENTS]:
            env.events.send(SOURCE_TIME, item)
    else:
        for ring, records in items.items():
            for item in records:
                env.send(ring, item)
    for ring, records in items.items():
        await env.wait_index(ring, len(records))
    await env.settle(100)
    status = env.status(error_ring)
    assert status["fail_count"] == 1 and status["last_fail"] == error_index, status
    assert env.errors[error_ring] == 1 and sum(env.errors) == 1, env.errors
    assert env.read_copy(error_ring) == len(items[error_ring])
    for ring, records in items.items():
        good = [k for k in range(len(records)) if not (ring == error_ring and k == error_index)]
        for k in good:
            expect_records(env, ring, [records[k]], first_index=k)
    return env, items


@cocotb.test()
async def test_slverr_mid_record(dut):
    """SLVERR on a middle beat: the slot is skipped, counted and reported by an event."""
    env, _ = await error_run(dut, DUMP, SLVERR, error_index=2, beat=3)
    errors = events_of_type(env, env.status(EVENTS)["write_index"], EV_RING_ERROR)
    assert [(w[1], w[2], w[3]) for w in errors] == [(DUMP, 2, 0)], errors
    assert env.status(DUMP)["write_index"] == 6
    dut._log.info("dump record 2 failed with SLVERR, index advanced to 6")
    env.bus.check()


@cocotb.test()
async def test_decerr_mid_record(dut):
    """DECERR on a middle beat of a measurement record, with the event's DECERR bit set."""
    env, _ = await error_run(dut, MEAS, DECERR, error_index=4, beat=2)
    errors = events_of_type(env, env.status(EVENTS)["write_index"], EV_RING_ERROR)
    assert [(w[1], w[2], w[3]) for w in errors] == [(MEAS | 4, 4, 0)], errors
    dut._log.info("measurement record 4 failed with DECERR")
    env.bus.check()


@cocotb.test()
async def test_events_ring_error_raises_no_event(dut):
    """A failed write of the events ring is counted and flagged but raises no event."""
    env, items = await error_run(dut, EVENTS, SLVERR, error_index=1, beat=1)
    await env.settle(200)
    count = env.status(EVENTS)["write_index"]
    assert count == len(items[EVENTS]), f"events ring holds {count} records"
    records = env.event_records(count)
    types = [(w[0] >> 16) & 0xFF for k, w in enumerate(records) if k != 1]
    assert types == [EV_EPOCH] * (count - 1), [hex(t) for t in types]
    dut._log.info("events ring failure counted, no event raised")
    env.bus.check()


async def publish_one(env, ring, item, copy_address):
    """Send one record, wait for its publication and for the index copy it causes to be answered."""
    index = env.status(ring)["write_index"]
    copies = copy_bursts(env, copy_address)
    env.send(ring, item)
    await env.wait_index(ring, index + 1)
    for _ in range(2000):
        if copy_bursts(env, copy_address) > copies:
            break
        await RisingEdge(env.dut.core_clk_i)
    assert copy_bursts(env, copy_address) == copies + 1, f"no index copy after record {index}"
    await env.settle(60)


def copy_bursts(env, copy_address):
    return sum(1 for address, length in env.bus.write_bursts if address == copy_address)


@cocotb.test()
async def test_index_copy_error(dut):
    """A failed index copy is counted and flagged, raises no event and is written again later."""
    env = DmaEnv(dut, memory="error")
    await env.start()
    env.memory.store_failed = False
    await env.enable(MEAS, size_log2=4, copy_offset=0x400)
    await env.enable(EVENTS, size_log2=4)
    copy_address = env.cfg[MEAS]["base"] + 0x400
    rng = random.Random(25)
    meas = [random_meas(rng) for _ in range(8)]

    # Fail record 1 so that the last failed index holds a known value
    env.memory.write_errors[env.cfg[MEAS]["base"] + 1 * RECORD_BYTES[MEAS]] = SLVERR
    for item in meas[:3]:
        await publish_one(env, MEAS, item, copy_address)
    status = env.status(MEAS)
    assert (status["fail_count"], status["last_fail"]) == (1, 1), status
    assert env.errors[MEAS] == 1, env.errors
    assert env.read_copy(MEAS) == 3
    env.memory.write_errors.clear()
    dut._log.info("record 1 failed: fail count 1, last failed index 1, copy 3")

    # Fail every copy with SLVERR, then DECERR
    for k, resp in zip(range(3, 7), (SLVERR, SLVERR, DECERR, DECERR)):
        env.memory.write_errors[copy_address] = resp
        await publish_one(env, MEAS, meas[k], copy_address)
        failed = k - 2
        status = env.status(MEAS)
        assert status["write_index"] == k + 1, status
        assert status["fail_count"] == 1 + failed, f"fail count {status['fail_count']} after " \
            f"{failed} failed copies"
        assert status["last_fail"] == 1, f"last failed index moved to {status['last_fail']}"
        assert env.errors[MEAS] == 1 + failed, f"{env.errors[MEAS]} ring error pulses"
        assert env.read_copy(MEAS) == 3, "a failed copy reached memory"
        dut._log.info("copy of index %d failed with %s: fail count %d, last failed index %d",
                      k + 1, "SLVERR" if resp == SLVERR else "DECERR", status["fail_count"],
                      status["last_fail"])

    # Clear the region and publish once more
    env.memory.write_errors.clear()
    await publish_one(env, MEAS, meas[7], copy_address)
    status = env.status(MEAS)
    assert status == {"write_index": 8, "fail_count": 5, "last_fail": 1, "full": 0,
                      "dropped": 0}, status
    assert env.read_copy(MEAS) == 8, f"copy {env.read_copy(MEAS)} after the region was cleared"
    assert env.errors == [0, 5, 0, 0], env.errors
    dut._log.info("copy written again as 8 at the next publication")

    # Every record but the failed one is readable, and only record 1 raised an event
    for k in range(8):
        if k != 1:
            expect_records(env, MEAS, [meas[k]], first_index=k)
    await env.settle(100)
    count = env.status(EVENTS)["write_index"]
    errors = events_of_type(env, count, EV_RING_ERROR)
    assert [(w[1], w[2], w[3]) for w in errors] == [(MEAS, 1, 0)], errors
    assert count == 1, f"events ring holds {count} records"
    assert copy_bursts(env, copy_address) == 8
    dut._log.info("records readable, one RING_ERROR event for record 1 and none for copies")
    env.bus.check()


@cocotb.test()
async def test_publication_order_under_backpressure(dut):
    """Indexes advance only over complete records and the memory copy never runs ahead."""
    env = DmaEnv(dut)
    await env.start()
    rng = random.Random(15)
    ram = env.memory
    ram.write_if.aw_channel.set_pause_generator(iter(lambda: rng.random() < 0.5, None))
    ram.write_if.w_channel.set_pause_generator(iter(lambda: rng.random() < 0.6, None))
    ram.write_if.b_channel.set_pause_generator(iter(lambda: rng.random() < 0.5, None))
    for ring in range(4):
        await env.enable(ring, size_log2=3, copy_offset=0x800, count=rng.randrange(1, 4))
    items = {DUMP: [random_dump(rng) for _ in range(40)], MEAS: [random_meas(rng) for _ in range(40)],
             ACQ: [random_acq(rng) for _ in range(12)],
             EVENTS: [random_event(rng, EV_CMD_REJECTED) for _ in range(30)]}
    for ring in (DUMP, MEAS, ACQ):
        env.drivers[ring].gap = 0.3
        for item in items[ring]:
            env.send(ring, item)
    for item in items[EVENTS]:
        env.events.send(SOURCE_ACQ, item)

    published = [0] * 4
    checked = 0
    for _ in range(60000):
        await RisingEdge(dut.core_clk_i)
        for ring in range(4):
            index = env.status(ring)["write_index"]
            copy = env.read_copy(ring)
            assert copy <= index, f"ring {ring} memory copy {copy} ahead of the register {index}"
            while published[ring] < index:
                expect_records(env, ring, [items[ring][published[ring]]], published[ring])
                published[ring] += 1
                checked += 1
            # Firmware consumes two records behind the writer
            if index - env.cfg[ring]["read_index"] >= 6:
                env.configure(ring, read_index=index - 2)
        if published == [len(items[r]) for r in range(4)]:
            break
    assert published == [len(items[r]) for r in range(4)], published
    await env.settle(300)
    for ring in range(4):
        assert env.read_copy(ring) == len(items[ring]), f"ring {ring} copy {env.read_copy(ring)}"
    dut._log.info("%d publications checked against complete records in memory", checked)
    env.bus.check()


@cocotb.test()
async def test_eight_writes_outstanding(dut):
    """Eight record bursts go out before the first response, never a ninth."""
    env = DmaEnv(dut, memory="error")
    await env.start()
    await env.enable(DUMP, size_log2=5)
    env.memory.hold_responses = True
    rng = random.Random(16)
    dumps = [random_dump(rng) for _ in range(12)]
    for item in dumps:
        env.send(DUMP, item)
    await env.settle(300)
    assert env.bus.outstanding == 8, f"{env.bus.outstanding} writes outstanding"
    assert env.bus.write_beats == 8 * 8
    assert env.status(DUMP)["write_index"] == 0
    env.memory.release()
    await env.wait_index(DUMP, 12)
    await env.settle(50)
    assert env.bus.max_outstanding == 8
    expect_records(env, DUMP, dumps)
    dut._log.info("8 writes outstanding at most, all 12 records published in order")
    env.bus.check()


@cocotb.test()
async def test_no_burst_crosses_4k(dut):
    """Rings that end at 4 KB boundaries and index copies beside them never cross a page."""
    env = DmaEnv(dut)
    await env.start()
    bases = [0x0FC0 - 0x40 * 3, 0x1FE0 - 0x20 * 3, 0x3FC0, 0x4FF0 - 0x10 * 5]
    for ring in range(4):
        await env.enable(ring, size_log2=3, base=bases[ring], copy_offset=0x200)
    rng = random.Random(17)
    items = {DUMP: [random_dump(rng) for _ in range(20)], MEAS: [random_meas(rng) for _ in range(20)],
             ACQ: [random_acq(rng) for _ in range(6)]}
    for ring, records in items.items():
        for item in records:
            env.send(ring, item)
    for _ in range(40000):
        await RisingEdge(dut.core_clk_i)
        done = True
        for ring, records in items.items():
            index = env.status(ring)["write_index"]
            env.configure(ring, read_index=index)
            done = done and index == len(records)
        if done:
            break
    assert done
    pages = {address >> 12 for address, _ in env.bus.write_bursts}
    dut._log.info("%d write bursts over pages %s", len(env.bus.write_bursts), sorted(pages))
    env.bus.check()


@cocotb.test()
async def test_coalesce_by_count(dut):
    """The ring interrupt fires at every third record and clears its count."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(MEAS, size_log2=5, count=3)
    rng = random.Random(18)
    for _ in range(8):
        env.send(MEAS, random_meas(rng))
    await env.wait_index(MEAS, 8)
    await env.settle(2000)
    assert env.irq[MEAS] == 2, f"{env.irq[MEAS]} interrupts for 8 records at a count of 3"
    for _ in range(1):
        env.send(MEAS, random_meas(rng))
    await env.wait_index(MEAS, 9)
    await env.settle(50)
    assert env.irq[MEAS] == 3
    env.configure(MEAS, count=0)
    env.send(MEAS, random_meas(rng))
    await env.wait_index(MEAS, 10)
    await env.settle(50)
    assert env.irq[MEAS] == 4, "a count of 0 acts as 1"
    dut._log.info("count coalescing: %d interrupts", env.irq[MEAS])


@cocotb.test()
async def test_coalesce_by_timeout(dut):
    """A lone record raises the interrupt once the timeout has run from its publication."""
    env = DmaEnv(dut)
    await env.start()
    timeout = 3
    await env.enable(ACQ, size_log2=4, count=100, timeout=timeout)
    rng = random.Random(19)
    env.send(ACQ, random_acq(rng))
    await env.wait_index(ACQ, 1)
    published = env.cycle
    await ClockCycles(dut.core_clk_i, 256 * timeout + 50)
    assert env.irq[ACQ] == 1, f"{env.irq[ACQ]} interrupts"
    delay = env.irq_cycles[ACQ][0] - published
    assert 256 * timeout <= delay <= 256 * timeout + 4, f"interrupt {delay} cycles after publication"
    dut._log.info("timeout interrupt %d cycles after publication (timeout %d)", delay, 256 * timeout)

    # Records arriving later restart the timing from the first of them
    env.send(ACQ, random_acq(rng))
    await env.wait_index(ACQ, 2)
    published = env.cycle
    await ClockCycles(dut.core_clk_i, 200)
    env.send(ACQ, random_acq(rng))
    await ClockCycles(dut.core_clk_i, 256 * timeout)
    assert env.irq[ACQ] == 2
    delay = env.irq_cycles[ACQ][1] - published
    assert 256 * timeout <= delay <= 256 * timeout + 4, f"interrupt {delay} cycles after publication"


@cocotb.test()
async def test_publish_as_timeout_fires(dut):
    """A record published in the cycle in which the timeout fires counts toward the next interrupt."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(ACQ, size_log2=6, count=100, timeout=1)
    rng = random.Random(29)
    seen = []
    clock = [0]

    async def watch():
        """Note every publication and interrupt of the ring by cycle."""
        index = 0
        while True:
            await RisingEdge(dut.core_clk_i)
            clock[0] += 1
            if env.status(ACQ)["write_index"] != index:
                index = env.status(ACQ)["write_index"]
                seen.append((clock[0], "publish"))
            if Bits.get(dut.ring_irq_o) >> ACQ & 1:
                seen.append((clock[0], "irq"))

    async def publish():
        sent = clock[0]
        count = len([k for _, k in seen if k == "publish"])
        env.send(ACQ, random_acq(rng))
        while len([k for _, k in seen if k == "publish"]) == count:
            await RisingEdge(dut.core_clk_i)
        return sent, [c for c, k in seen if k == "publish"][-1]

    cocotb.start_soon(watch())

    # Measure the delay from a send to its publication and from a publication to its timeout
    sent, published = await publish()
    latency = published - sent
    await ClockCycles(dut.core_clk_i, 400)
    to_interrupt = [c for c, k in seen if k == "irq"][0] - published
    dut._log.info("publication %d cycles after the send, timeout %d cycles after the publication",
                  latency, to_interrupt)

    # Publish a second record around the timeout of the first, one cycle apart in each trial
    met = 0
    for offset in range(-3, 4):
        start = len(seen)
        _, first = await publish()
        await ClockCycles(dut.core_clk_i, first + to_interrupt - latency + offset - clock[0])
        _, second = await publish()
        await ClockCycles(dut.core_clk_i, 700)
        interrupts = [c for c, k in seen[start:] if k == "irq"]
        assert interrupts, f"offset {offset}: no interrupt"
        want = 1 if second < interrupts[0] else 2
        met += second == interrupts[0]
        assert len(interrupts) == want, (f"offset {offset}: second record published {second - first}"
                                         f" cycles after the first, interrupts at "
                                         f"{[c - first for c in interrupts]}, expected {want}")
    assert met >= 1, "no trial published its record in the cycle of the timeout"
    dut._log.info("%d of 7 trials published a record as the timeout fired, each got its interrupt",
                  met)


@cocotb.test()
async def test_read_index_meets_publication(dut):
    """A read index written before the publication that would fill a ring keeps it from reading
    full, one written well after it lets the ring fill and raise RING_FULL, and both the
    publication and the read index take effect whenever they meet."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(EVENTS, size_log2=6)
    await env.enable(MEAS, size_log2=1)
    rng = random.Random(31)
    sent_items = []
    edge = [0]
    changes = []
    rises = []
    plan = {}

    async def watch():
        """Count edges, apply a planned read index on its edge and note each publication and
        each rise of the full flag."""
        index = 0
        full = 0
        while True:
            await RisingEdge(dut.core_clk_i)
            edge[0] += 1
            if edge[0] in plan:
                env.configure(MEAS, read_index=plan.pop(edge[0]))
            if env.status(MEAS)["full"] and not full:
                rises.append(edge[0])
            full = env.status(MEAS)["full"]
            if env.status(MEAS)["write_index"] != index:
                index = env.status(MEAS)["write_index"]
                changes.append((edge[0], index))

    async def publish(count):
        """Send count records together and return the edge of the send and the record list."""
        await RisingEdge(dut.core_clk_i)
        sent = edge[0]
        items = [random_meas(rng) for _ in range(count)]
        for item in items:
            env.send(MEAS, item)
        sent_items.extend(items)
        return sent, items

    def full_events():
        return len(events_of_type(env, env.status(EVENTS)["write_index"], EV_RING_FULL))

    cocotb.start_soon(watch())

    # Time a record sent into a ring of two slots that holds one unread record
    await publish(1)
    await env.wait_index(MEAS, 1)
    await env.settle(20)
    sent, _ = await publish(2)
    await env.wait_index(MEAS, 2)
    await env.settle(2)
    latency = [e for e, index in changes if index == 2][0] - sent
    env.configure(MEAS, read_index=1)
    await env.wait_index(MEAS, 3)
    env.configure(MEAS, read_index=3)
    await env.settle(50)
    dut._log.info("record seen published %d edges after the send", latency)

    # Consume the unread record at edges around the publication that fills the ring. A planned
    # read index reaches the ring one edge after it is driven, and the status is assumed to show
    # an index one edge after the ring takes it, so offset 0 lands on the publication's own edge
    # if that holds. The offsets next to it are only recorded, because the ports cannot tell.
    outcomes = []
    for offset in range(-3, 4):
        first = env.status(MEAS)["write_index"]
        before = full_events()
        rises_before = len(rises)
        await publish(1)
        await env.wait_index(MEAS, first + 1)
        await env.settle(20)
        sent, _ = await publish(2)
        plan[sent + latency + offset - 2] = first + 1
        await env.wait_index(MEAS, first + 3)
        await env.settle(50)
        seen = [e for e, index in changes if index == first + 2][-1] - sent
        actual = offset + latency - seen
        raised = full_events() - before - 1
        fills = len(rises) - rises_before
        outcomes.append((actual, raised))
        dut._log.info("read index %d edges from the filling publication: %d extra RING_FULL, "
                      "full flag rose %d times", actual, raised, fills)
        assert fills == raised + 1, f"offset {actual}: the full flag rose {fills} times and " \
                                    f"{raised + 1} RING_FULL events were raised"
        assert env.status(MEAS)["write_index"] == first + 3
        if actual <= -1:
            assert raised == 0, f"offset {actual}: a read index taken before the publication " \
                                f"left the ring full ({raised} extra RING_FULL)"
        elif actual >= 2:
            assert raised == 1, f"offset {actual}: {raised} extra RING_FULL, expected 1"
        env.configure(MEAS, read_index=first + 3)
        await env.settle(20)
    assert {0, 1} <= {actual for actual, _ in outcomes}, \
        f"the read index never met the publication: {outcomes}"
    steps = [raised for _, raised in sorted(outcomes)]
    assert steps == sorted(steps) and set(steps) <= {0, 1}, f"RING_FULL by offset {outcomes}"

    # Every record was written bit-exact in its slot before its slot was reused
    published = env.sessions[MEAS][-1]
    assert len(published) == len(sent_items)
    for index, item in enumerate(sent_items):
        want = expected_words(MEAS, item, index & 0xFFFF)
        assert published[index] == want, f"record {index} differs"
    env.bus.check()


async def read_command(env, address, words, ready_rate=1.0, rng=None):
    dut = env.dut
    dut.rd_cmd_addr_i.value = address
    dut.rd_cmd_words_i.value = words
    dut.rd_cmd_valid_i.value = 1
    while True:
        await RisingEdge(dut.core_clk_i)
        if Bits.get(dut.rd_cmd_ready_o):
            break
    dut.rd_cmd_valid_i.value = 0
    data = []
    error = None
    while True:
        ready = rng.random() < ready_rate if rng else 1
        dut.rd_data_ready_i.value = int(ready)
        await RisingEdge(dut.core_clk_i)
        if ready and Bits.get(dut.rd_data_valid_o):
            data.append(Bits.get(dut.rd_data_o))
            last = Bits.get(dut.rd_data_last_o)
            assert last == (len(data) == words), f"last flag on word {len(data)} of {words}"
            if last:
                error = Bits.get(dut.rd_data_error_o)
                break
    dut.rd_data_ready_i.value = 1
    return data, error


@cocotb.test()
async def test_read_path(dut):
    """Code loads read in bursts of up to 16 beats inside a page, with errors reported."""
    env = DmaEnv(dut, memory="error")
    await env.start()
    rng = random.Random(20)
    image = bytes(rng.randrange(256) for _ in range(0x6000))
    env.memory.mem[0x20000:0x26000] = image
    cases = [(0x20000, 1), (0x20000, 16), (0x20008, 37), (0x20F80, 40), (0x20FF8, 3),
             (0x21000 - 8 * 20, 600), (0x22008, 2000)]
    for address, words in cases:
        before = len(env.bus.read_bursts)
        data, error = await read_command(env, address, words, ready_rate=0.7, rng=rng)
        offset = address - 0x20000
        want = [int.from_bytes(image[offset + 8 * k:offset + 8 * k + 8], "little")
                for k in range(words)]
        assert data == want, f"read {address:#x}+{words} returned other data"
        assert error == 0
        bursts = env.bus.read_bursts[before:]
        assert sum(length for _, length in bursts) == words
        dut._log.info("read %#x + %d words in %d bursts", address, words, len(bursts))

    # An error on one beat reports with the last word and the read still ends
    env.memory.read_errors[0x20F88] = SLVERR
    data, error = await read_command(env, 0x20F80, 40)
    assert len(data) == 40 and error == 1
    env.memory.read_errors = {0x23000: DECERR}
    data, error = await read_command(env, 0x22FF0, 3)
    assert len(data) == 3 and error == 1
    data, error = await read_command(env, 0x22FF0, 2)
    assert error == 0, "error flag carried into the next command"
    dut._log.info("read errors reported on the last word")
    env.bus.check()


async def drain_events(env):
    """Read the events ring as it fills, freeing each record, until every source is idle."""
    records = []
    quiet = 0
    for _ in range(40000):
        await RisingEdge(env.dut.core_clk_i)
        index = env.status(EVENTS)["write_index"]
        quiet = 0 if len(records) < index else quiet + 1
        while len(records) < index:
            records.append(env.read_record(EVENTS, len(records)))
        env.configure(EVENTS, read_index=len(records))
        if env.events.idle() and quiet > 300:
            break
    return records


@cocotb.test()
async def test_events_lost_and_waiting_sources(dut):
    """With the events ring full, pulse sources lose events and count them, waiting sources hold."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(EVENTS, size_log2=2)
    rng = random.Random(21)
    waiting = {s: [random_event(rng, EV_CMD_REJECTED) for _ in range(6)]
               for s in (SOURCE_DISPATCH, SOURCE_BSYNC, SOURCE_ACQ, SOURCE_START)}
    pulsed = {s: [random_event(rng, EV_LOCK) for _ in range(10)]
              for s in (SOURCE_CORR, SOURCE_FE, SOURCE_TIME, SOURCE_LOOP)}
    for source, items in list(waiting.items()) + list(pulsed.items()):
        for item in items:
            env.events.send(source, item)
    await env.settle(400)
    lost = sum(len(x) for x in env.events.lost)
    assert lost > 0, "no event was lost with the events ring full"
    assert env.events.lost_pulses == lost, f"{env.events.lost_pulses} pulses for {lost} lost events"
    for source in CAN_WAIT:
        assert env.events.lost[source] == []
    dut._log.info("%d events lost and counted while the ring was full", lost)

    # Drain the ring and check every accepted event arrives once, each source in order
    records = await drain_events(env)
    assert [w[0] & 0xFFFF for w in records] == list(range(len(records))), "sequence numbers skip"
    owner = {}
    for source, items in enumerate(env.events.accepted):
        for item in items:
            owner[item["word1"]] = source
    received = [[] for _ in range(NUM_SOURCES)]
    full_events = 0
    for words in records:
        if (words[0] >> 16) & 0xFF == EV_RING_FULL:
            full_events += 1
            assert words[1] == EVENTS
            continue
        received[owner[words[1]]].append(words)
    for source, items in enumerate(env.events.accepted):
        want = [expected_words(EVENTS, item, 0)[1:] for item in items]
        assert [w[1:] for w in received[source]] == want, f"source {source} events differ"
    for source in CAN_WAIT:
        assert len(env.events.accepted[source]) == len(waiting[source])
    assert full_events >= 1
    dut._log.info("%d events delivered in order per source, %d RING_FULL events", len(records),
                  full_events)
    env.bus.check()


@cocotb.test()
async def test_events_lost_storm(dut):
    """A storm of lost events, several a cycle for longer than 255 cycles, is counted in full."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(EVENTS, size_log2=2)
    rng = random.Random(27)
    for source in (SOURCE_CORR, SOURCE_FE, SOURCE_TIME, SOURCE_LOOP):
        for _ in range(300):
            env.events.send(source, random_event(rng, EV_LOCK))
    while not env.events.idle():
        await RisingEdge(dut.core_clk_i)
    lost = sum(len(x) for x in env.events.lost)
    dut._log.info("%d events lost in the storm, waiting for their pulses", lost)
    await env.settle(lost + 200)
    assert lost > 1000, f"only {lost} events lost"
    assert env.events.lost_pulses == lost, f"{env.events.lost_pulses} pulses for {lost} lost events"
    dut._log.info("%d lost events counted", lost)


@cocotb.test()
async def test_own_events_lost_at_full_events_ring(dut):
    """Ring errors raised while the events ring stays full are counted as lost when their slot
    still holds an earlier one, and those that found room arrive in order when the ring drains."""
    env = DmaEnv(dut, memory="error")
    await env.start()
    await env.enable(EVENTS, size_log2=2)
    await env.enable(DUMP, size_log2=4)
    rng = random.Random(25)

    # Fill the events ring and everything ahead of it with rejections, which wait
    waiting = [random_event(rng, EV_CMD_REJECTED) for _ in range(24)]
    for item in waiting:
        env.events.send(SOURCE_DISPATCH, item)
    await env.wait_index(EVENTS, 4)
    await env.settle(100)
    assert env.status(EVENTS)["full"] == 1 and not env.events.idle(), "events side not blocked"

    # Fail every dump record while the events side stays blocked
    failing = 8
    for index in range(failing):
        env.memory.write_errors[env.cfg[DUMP]["base"] + index * RECORD_BYTES[DUMP]] = SLVERR
    for _ in range(failing):
        env.send(DUMP, random_dump(rng))
    await env.wait_index(DUMP, failing)
    await env.settle(100)
    status = env.status(DUMP)
    assert status["fail_count"] == failing and env.errors[DUMP] == failing, status
    lost = env.events.lost_pulses
    assert lost > 0, "no ring error was lost with the events ring full"
    assert env.status(EVENTS)["write_index"] == 4
    dut._log.info("%d dump records failed, %d of their events lost", failing, lost)

    # Drain: every rejection arrives, and each ring error that was kept arrives once, in order
    records = await drain_events(env)
    assert [w[0] & 0xFFFF for w in records] == list(range(len(records))), "sequence numbers skip"
    kinds = [(w[0] >> 16) & 0xFF for w in records]
    rejected = [w[1:] for w, kind in zip(records, kinds) if kind == EV_CMD_REJECTED]
    assert rejected == [expected_words(EVENTS, item, 0)[1:] for item in waiting]
    errors = [w for w, kind in zip(records, kinds) if kind == EV_RING_ERROR]
    assert all(w[1] == DUMP and w[3] == 0 for w in errors), errors
    indexes = [w[2] for w in errors]
    assert indexes == sorted(set(indexes)) and set(indexes) <= set(range(failing)), indexes
    assert len(errors) + env.events.lost_pulses == failing, \
        f"{len(errors)} ring errors delivered and {env.events.lost_pulses} lost of {failing}"
    others = sorted({hex(kind) for kind in kinds} - {hex(EV_CMD_REJECTED), hex(EV_RING_ERROR),
                                                     hex(EV_RING_FULL)})
    assert not others, f"unexpected event types {others}"
    dut._log.info("%d ring errors delivered for records %s, %d lost and counted", len(errors),
                  indexes, env.events.lost_pulses)
    env.bus.check()


@cocotb.test()
async def test_throughput_at_quarter_write_ready(dut):
    """Dumps sustain far more than 104 per 100 us with write-ready held at 25%."""
    env = DmaEnv(dut)
    await env.start()
    rng = random.Random(22)
    env.memory.write_if.w_channel.set_pause_generator(iter(lambda: rng.random() >= 0.25, None))
    await env.enable(DUMP, size_log2=10, copy_offset=0x0)
    await env.enable(MEAS, size_log2=10)
    for _ in range(600):
        env.send(DUMP, random_dump(rng))
    for _ in range(40):
        env.send(MEAS, random_meas(rng))
    await env.wait_index(DUMP, 20)
    start_cycle, start_index = env.cycle, env.status(DUMP)["write_index"]
    window = 8000
    await ClockCycles(dut.core_clk_i, window)
    done = env.status(DUMP)["write_index"] - start_index
    per_100_us = done * CYCLES_PER_100_US / (env.cycle - start_cycle)
    dut._log.info("sustained %.0f dumps per 100 us at 25%% write-ready (%d in %d cycles)",
                  per_100_us, done, env.cycle - start_cycle)
    assert per_100_us >= 104, f"{per_100_us:.0f} dumps per 100 us"
    env.bus.check()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A core reset abandons open bursts, holds every port closed and restarts the rings at 0."""
    env = DmaEnv(dut)
    await env.start()
    for ring in range(4):
        await env.enable(ring, size_log2=4, copy_offset=0x800)
    rng = random.Random(23)
    env.memory.write_if.w_channel.set_pause_generator(iter(lambda: rng.random() < 0.5, None))
    for _ in range(10):
        env.send(DUMP, random_dump(rng))
        env.send(MEAS, random_meas(rng))
    for _ in range(40):
        await RisingEdge(dut.core_clk_i)
        if Bits.get(dut.m_axi_wvalid_o) and not Bits.get(dut.m_axi_wlast_o):
            break
    assert Bits.get(dut.m_axi_wvalid_o), "no burst open to cut"
    for driver in env.drivers:
        driver.queue.clear()

    # Hold reset in the middle of a burst
    dut.core_rst_ni.value = 0
    for _ in range(4):
        await RisingEdge(dut.core_clk_i)
        closed = {name: Bits.get(getattr(dut, name)) for name in (
            "dump_ready_o", "meas_ready_o", "acq_ready_o", "ev_ready_o", "rd_cmd_ready_o",
            "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_arvalid_o", "m_axi_bready_o",
            "m_axi_rready_o", "ring_irq_o", "ring_error_o", "acq_seq_o", "loss_valid_o",
            "events_lost_o", "rd_data_valid_o")}
        assert not any(closed.values()), f"ports open in reset: {closed}"
    for ring in range(4):
        assert env.status(ring) == {"write_index": 0, "fail_count": 0, "last_fail": 0, "full": 0,
                                    "dropped": 0}

    # Present records from the first cycle after reset
    dumps = [random_dump(rng) for _ in range(5)]
    events = [random_event(rng, EV_CMD_REJECTED) for _ in range(3)]
    for item in dumps:
        env.send(DUMP, item)
    for item in events:
        env.events.send(SOURCE_DISPATCH, item)
    dut.core_rst_ni.value = 1
    for cycle in range(2):
        await RisingEdge(dut.core_clk_i)
        issued = [Bits.get(dut.m_axi_awvalid_o), Bits.get(dut.m_axi_wvalid_o),
                  Bits.get(dut.m_axi_arvalid_o)]
        assert issued == [0, 0, 0], f"AXI master active in cycle {cycle} after reset"
    await env.wait_index(DUMP, 5)
    await env.wait_index(EVENTS, 3)
    await env.settle(100)
    expect_records(env, DUMP, dumps)
    expect_records(env, EVENTS, events)
    assert env.read_copy(DUMP) == 5
    assert env.status(MEAS)["write_index"] == 0
    dut._log.info("reset in mid-burst: rings restarted at 0 and the first records after reset landed")
    env.bus.check()


@cocotb.test()
async def test_disabled_ring_discards(dut):
    """A disabled ring takes its records, writes nothing and counts each in its drop count."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(EVENTS, size_log2=4)
    rng = random.Random(24)
    for _ in range(20):
        env.send(DUMP, random_dump(rng))
        env.send(ACQ, random_acq(rng))
    await env.settle(100)
    assert env.drivers[DUMP].idle() and env.drivers[ACQ].idle()
    assert env.bus.write_bursts == [] and env.losses == []
    assert env.status(DUMP)["write_index"] == 0 and env.status(EVENTS)["write_index"] == 0
    assert env.dropped[DUMP] == 20 and env.dropped[ACQ] == 20, env.dropped

    # Enabling later starts at index and sequence 0
    await env.enable(DUMP, size_log2=3)
    dumps = [random_dump(rng) for _ in range(3)]
    for item in dumps:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 3)
    await env.settle(50)
    expect_records(env, DUMP, dumps)

    # Disabling with records waiting at a full ring flushes them
    more = [random_dump(rng) for _ in range(10)]
    for item in more:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 8)
    await env.settle(50)
    dropped_before = env.dropped[DUMP]
    env.configure(DUMP, enable=0)
    await env.settle(20)
    assert env.status(DUMP)["write_index"] == 8, "write index not kept while disabled"
    assert env.dropped[DUMP] - dropped_before == 5, "queued records not counted as dropped"
    await env.enable(DUMP, read_index=0)
    await env.settle(20)
    late = [random_dump(rng) for _ in range(2)]
    for item in late:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 2)
    await env.settle(50)
    assert env.status(DUMP)["write_index"] == 2, "flushed records were written after re-enable"
    expect_records(env, DUMP, late)
    dut._log.info("disabled rings discard their records")
    env.bus.check()


def lost_positions(env, taken):
    """Positions in the taken dumps of the copies a full ring dropped, each named by its channel."""
    lost = {channel for _, channel, _ in env.losses}
    return {k for k, item in enumerate(taken) if item.get("channel") in lost} if lost else set()


async def disable_case(dut, ring, length, hold_writes, seed):
    """Disable one ring for length cycles with records queued behind backpressure.

    The expected outcome is the specification's rule applied to what the testbench offered: the
    first records published before the disable keep their place, the queued and later offered ones
    are dropped and counted, and the next enabled period publishes only records offered after it
    started, from sequence 0.
    """
    env = DmaEnv(dut, memory="error", seed=seed)
    await env.start()
    rng = random.Random(seed)
    env.memory.w.set_pause_generator(iter(lambda: rng.random() < 0.5, None))
    if ring != EVENTS:
        await env.enable(EVENTS, size_log2=8)
    if hold_writes:
        # Hold write responses, so the ring's eight writes stay outstanding across the disable
        env.memory.hold_responses = True
        await env.enable(ring, size_log2=5)
    else:
        # Let a full ring hold its queue, with every issued write answered
        await env.enable(ring, size_log2=3)

    made = []

    def make(r):
        # Give every dump its own channel, so a lost copy names the dump it was
        if r == DUMP:
            item = random_dump(rng, channel=len(made) % 104)
        elif r == EVENTS:
            item = random_event(rng, EV_CMD_REJECTED)
        else:
            item = {MEAS: random_meas, ACQ: random_acq}[r](rng)
        made.append(item)
        return item

    def offer(item):
        if ring == EVENTS:
            env.events.send(SOURCE_DISPATCH, item)
        else:
            env.send(ring, item)

    def accepted():
        return env.events.accepted[SOURCE_DISPATCH] if ring == EVENTS else env.drivers[ring].accepted

    # Fill the writes in flight and the queue, with records still waiting at the input. A full
    # dump ring drops further dumps as lost copies instead of holding them.
    first = [make(ring) for _ in range(8 + QUEUE_DEPTH[ring] + (12 if ring == EVENTS else 4))]
    for item in first:
        offer(item)
    await env.settle(400)
    taken_enabled = len(accepted())
    copies_lost = len(env.losses)
    if ring != DUMP or hold_writes:
        assert taken_enabled < len(first), "no record left waiting at the input"
    issued = sum(1 for address, _ in env.bus.write_bursts
                 if env.cfg[ring]["base"] <= address < env.cfg[ring]["base"] + 0x10000)
    dut._log.info("ring %d: %d records taken, %d bursts issued before the disable", ring,
                  taken_enabled, issued)

    # Disable for the given number of cycles and offer more records while it is disabled
    dropped_before = env.dropped[ring]
    await RisingEdge(dut.core_clk_i)
    env.configure(ring, enable=0)
    await ClockCycles(dut.core_clk_i, length)
    if length > 100:
        # Publish the records in flight while the ring stays disabled
        for _ in range(3):
            offer(make(ring))
        if hold_writes:
            env.memory.release()
        await env.settle(300)
        status = env.status(ring)
        assert status["full"] == 0, "a disabled ring shows full"
        assert status["write_index"] == len(env.sessions[ring][0]) >= issued, \
            f"write index {status['write_index']} while disabled"
    await env.enable(ring, read_index=0)
    await env.settle(300)
    if env.memory.hold_responses:
        env.memory.release()
    await env.settle(300)

    # Records offered after the ring started again
    second = [make(ring) for _ in range(5)]
    for item in second:
        offer(item)
    for _ in range(4000):
        await RisingEdge(dut.core_clk_i)
        if env.events.idle() and all(d.idle() for d in env.drivers):
            break
    await env.settle(400)

    sessions = env.sessions[ring]
    assert len(sessions) == 2, f"{len(sessions)} enabled periods seen"
    published_first, published_second = len(sessions[0]), len(sessions[1])
    taken = accepted()
    dropped = env.dropped[ring] - dropped_before
    assert published_first >= issued, "an issued record was not published"
    assert len(taken) == published_first + dropped + published_second + len(env.losses), (
        f"{len(taken)} records taken, {published_first} + {published_second} published, "
        f"{dropped} dropped, {len(env.losses)} copies lost")
    assert published_first + published_second == sum(
        1 for address, _ in env.bus.write_bursts
        if env.cfg[ring]["base"] <= address < env.cfg[ring]["base"] + RECORD_BYTES[ring] * 32), \
        "a dropped record was written"
    kept = [item for k, item in enumerate(taken) if k not in lost_positions(env, taken)]
    for session, items in ((sessions[0], kept[:published_first]),
                           (sessions[1], taken[len(taken) - published_second:])):
        for index, (got, item) in enumerate(zip(session, items)):
            want = expected_words(ring, item, index)
            assert got == want, f"ring {ring} record {index}: {[hex(w) for w in got]}"
    assert published_second >= len(second), "records offered after the start were not published"

    # One RING_DISABLED event carries the records dropped from the queue at the disable
    queued = taken_enabled - copies_lost - published_first
    if ring != EVENTS:
        assert 0 <= queued <= QUEUE_DEPTH[ring], f"{queued} records queued at the disable"
        events = events_of_type(env, env.status(EVENTS)["write_index"], EV_RING_DISABLED)
        assert [(w[1], w[2] | w[3] << 32) for w in events] == \
            [(ring | queued << 16, env.sample_count)], [hex(w[1]) for w in events]
    else:
        types = [(w[0] >> 16) & 0xFF for session in sessions for w in session]
        assert EV_RING_DISABLED not in types, "the events ring reported its own disable"
    dut._log.info("ring %d disabled %d cycles: %d published before, %d dropped (%d queued), "
                  "%d published after", ring, length, published_first, dropped, queued,
                  published_second)
    env.bus.check()



@cocotb.test()
async def test_dump_copy_lost_once_per_error_bit(dut):
    """DUMP_COPY_LOST is raised only when ERR_STATUS[5] goes from 0 to 1, not after every drain."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(DUMP, size_log2=2)
    await env.enable(EVENTS, size_log2=5)
    rng = random.Random(23)

    async def fill_and_lose(lost):
        """Fill the four slots and the queue of eight, then offer copies that are lost."""
        items = [random_dump(rng) for _ in range(4 + 8 + lost)]
        for item in items:
            env.send(DUMP, item)
        while not env.drivers[DUMP].idle():
            await RisingEdge(dut.core_clk_i)
        await env.settle(50)
        return items[-lost:]

    async def drain(first, last):
        """Consume the ring up to index last, so that the queued copies are all written."""
        for index in range(first, last - 4, 4):
            env.configure(DUMP, read_index=index + 4)
            await env.wait_index(DUMP, index + 8)
        env.configure(DUMP, read_index=last)
        await env.settle(50)

    def copy_lost_events():
        return events_of_type(env, env.status(EVENTS)["write_index"], EV_DUMP_COPY_LOST)

    dropped = await fill_and_lose(3)
    assert env.losses == [(LOSS_RING_COPY, d["channel"], d["gen"]) for d in dropped], env.losses
    assert len(copy_lost_events()) == 1
    dut._log.info("first fill: 3 copies lost, one event, ERR_STATUS[5] set")

    # Copies written after a drain do not rearm the event while ERR_STATUS[5] stays set
    await drain(0, 12)
    assert env.status(DUMP)["write_index"] == 12
    await fill_and_lose(2)
    assert len(env.losses) == 5
    events = copy_lost_events()
    assert len(events) == 1, f"{len(events)} DUMP_COPY_LOST events while ERR_STATUS[5] stayed set"
    dut._log.info("second fill after a drain: 2 more copies lost, still one event")

    # Clearing the bit rearms it for the next loss
    await drain(12, 24)
    env.clear_copy_lost()
    dropped = await fill_and_lose(1)
    events = copy_lost_events()
    assert len(events) == 2, f"{len(events)} DUMP_COPY_LOST events after ERR_STATUS[5] was cleared"
    assert events[1][1] == dropped[0]["gen"] and (events[1][0] >> 24) == dropped[0]["channel"]
    dut._log.info("third fill after clearing ERR_STATUS[5]: one more event")
    env.bus.check()


def read_at(env, ring, address):
    data = env.memory.read(address, RECORD_BYTES[ring])
    return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(len(data) // 4)]


@cocotb.test()
async def test_ring_base_taken_at_start(dut):
    """A base written while the ring runs waits for the next start, so records stay in place."""
    env = DmaEnv(dut)
    await env.start()
    old_base = env.cfg[DUMP]["base"]
    await env.enable(DUMP, size_log2=3)
    rng = random.Random(21)
    dumps = [random_dump(rng) for _ in range(4)]
    for item in dumps[:2]:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 2)
    dut._log.info("two records published at base 0x%x", old_base)

    # Move the base while the ring stays enabled
    env.configure(DUMP, base=0x0030_0000)
    await env.settle(10)
    for item in dumps[2:]:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 4)
    for index in range(2, 4):
        got = read_at(env, DUMP, old_base + index * RECORD_BYTES[DUMP])
        want = expected_words(DUMP, dumps[index], index)
        bursts = [hex(address) for address, _ in env.bus.write_bursts[-2:]]
        assert got == want, (f"record {index} is not at the base the ring started with, "
                             f"last bursts went to {bursts}")
    dut._log.info("records 2 and 3 written at the base the ring started with")
    env.bus.check()


@cocotb.test()
async def test_ring_size_taken_at_start(dut):
    """A RING_CTRL write that keeps the ring enabled leaves its size until the next start."""
    env = DmaEnv(dut)
    await env.start()
    await env.enable(DUMP, size_log2=3)
    rng = random.Random(22)
    dumps = [random_dump(rng) for _ in range(5)]
    for item in dumps[:2]:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 2)
    dut._log.info("two of eight slots published")

    # Shrink the size with the enable bit still set
    env.configure(DUMP, size_log2=1)
    await env.settle(10)
    for item in dumps[2:]:
        env.send(DUMP, item)
    await env.wait_index(DUMP, 5, timeout=4000)
    await env.settle(50)
    assert env.status(DUMP)["full"] == 0, "ring of eight slots full after five records"
    base = env.cfg[DUMP]["base"]
    for index, item in enumerate(dumps):
        got = read_at(env, DUMP, base + index * RECORD_BYTES[DUMP])
        assert got == expected_words(DUMP, item, index), f"record {index} not in slot {index}"
    dut._log.info("five records published into the eight slots the ring started with")
    env.bus.check()


for case_ring, case_name in ((DUMP, "dumps"), (MEAS, "meas"), (ACQ, "acq"), (EVENTS, "events")):
    for case_length, case_hold, case_label in ((1, True, "one_cycle"),
                                               (3, case_ring == EVENTS, "short"),
                                               (400, True, "long")):
        def make_test(ring=case_ring, length=case_length, hold=case_hold):
            async def run(dut):
                await disable_case(dut, ring, length, hold, seed=100 + 10 * ring + length % 7)
            return run
        test = make_test()
        test.__name__ = f"test_disable_{case_name}_{case_label}"
        test.__qualname__ = test.__name__
        test.__doc__ = (f"Ring {case_ring} disabled for {case_length} cycles "
                        f"({'writes outstanding' if case_hold else 'ring full'}).")
        globals()[test.__name__] = cocotb.test()(test)
