# Top-level tests of the host path: registers, command FIFO, rings and interrupts

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from env import regs
from azmodel import acq, codes, commands, frontend, records
from azmodel.block import Block
from env.env import AzTest

# Commands whose unit this build leaves out
UNBUILT = (commands.OP_CHAN_LOOP, commands.OP_CODE_LOAD, commands.OP_LEGENDRE_BUILD,
           commands.OP_ACQ, commands.OP_BITSYNC, commands.OP_SECONDARY_SEARCH)
SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
FAST_RATE = int(0.4 * 2**32)
START_LEAD = 256


def rejected(record):
    return record.event_type == records.EV_CMD_REJECTED


class HostTest(AzTest):
    async def reject_events(self, count, timeout_cycles=100_000):
        """Wait until count CMD_REJECTED events have arrived and return them."""
        for _ in range(timeout_cycles // 256):
            await self.events.poll_once()
            found = [r for r in self.events.records if rejected(r)]
            if len(found) >= count:
                return found
            await ClockCycles(self.dut.core_clk, 256)
        raise AssertionError(f"only {len(found)} of {count} CMD_REJECTED events arrived")

    async def start_fast_channel(self, channel, band=0, dump_periods=1):
        now = await self.sample_count()
        return await self.start_channel(channel, SHORT_CODE, now + START_LEAD, band=band,
                                        code_rate=FAST_RATE, dump_periods=dump_periods)


@pyuvm.test(timeout_time=2000, timeout_unit="us")
class RegisterResetAndAccess(HostTest):
    """Reset values, read-write fields, partial strobes, read-only and unlisted addresses."""

    async def body(self):
        await self.bring_up(rings=False, play=False, fe=False)
        assert await self.driver.check_id(), "ID register through the firmware driver"
        config = regs.config_value(self.num_bands, self.has_weil, self.has_loop)
        wrong = []
        for address, value in regs.RESET_VALUES + [(regs.CONFIG, config)]:
            seen = await self.axil.read(address)
            if seen != value:
                wrong.append(f"0x{address:03x}: 0x{seen:08x} (expected 0x{value:08x})")
        assert not wrong, "reset values: " + ", ".join(wrong)
        self.progress("%d registers hold their reset values", len(regs.RESET_VALUES) + 1)

        # Write and read back the read-write fields
        fe_ctrl = 0x0000_0F00 | ((1 << self.num_bands) - 1)
        checks = [(regs.FE_CTRL, 0x0000_0F07, fe_ctrl), (regs.IRQ_ENABLE, 0x7F, 0x7F),
                  (regs.CMD_ARG0 + 28, 0xDEAD_BEEF, 0xDEAD_BEEF),
                  (regs.ring_reg(0, regs.RING_BASE_LO), 0x1234_567F, 0x1234_5640),
                  (regs.ring_reg(3, regs.RING_BASE_LO), 0x1234_567F, 0x1234_5670),
                  (regs.ring_reg(1, regs.RING_BASE_HI), 0x0000_00AB, 0x0000_00AB),
                  (regs.ring_reg(2, regs.RING_COALESCE), 0x0003_0010, 0x0003_0010)]
        for address, value, expected in checks:
            await self.axil.write_ok(address, value)
            seen = await self.axil.read(address)
            assert seen == expected, f"0x{address:03x} reads 0x{seen:08x} after writing 0x{value:08x}"

        # Write single bytes
        await self.axil.write_ok(regs.CMD_ARG0, 0x1122_3344)
        resp = await self.axil.write(regs.CMD_ARG0, 0xAABB_CCDD, strobe_bytes=(1, 1))
        assert resp == AxiResp.OKAY
        seen = await self.axil.read(regs.CMD_ARG0)
        assert seen == 0x1122_CC44, f"partial strobe gave 0x{seen:08x}"

        # Ignore writes to read-only and unlisted addresses
        for address in (regs.ID, regs.CONFIG, regs.STATUS, regs.EPOCH_COUNT_LO, 0x07C, 0x0F0,
                        regs.fe_agc_mag(2), regs.fe_dc(2), 0x300, 0x800, 0xFFC):
            before = await self.axil.read(address)
            resp = await self.axil.write(address, 0xFFFF_FFFF)
            assert resp == AxiResp.OKAY, f"write to 0x{address:03x} answered {resp}"
            after = await self.axil.read(address)
            assert after == before, f"0x{address:03x} changed from 0x{before:08x} to 0x{after:08x}"
        for address in (0x07C, 0x0F0, 0x18C, 0x300, 0x5FC, 0x800, 0xFFC):
            assert await self.axil.read(address) == 0, f"unlisted 0x{address:03x} reads nonzero"
        self.progress("read-write, partial strobe, read-only and unlisted addresses behave")

        # Write and read at once. A read taken no later than the write's last handshake returns
        # the old value.
        handshakes = {}
        watch = cocotb.start_soon(self.watch_handshakes(handshakes))
        write = self.axil.master.init_write(regs.IRQ_ENABLE, (0x55).to_bytes(4, "little"))
        read = self.axil.master.init_read(regs.IRQ_ENABLE, 4)
        await write.wait()
        await read.wait()
        watch.cancel()
        value = int.from_bytes(read.data.data, "little")
        written = max(handshakes["aw"], handshakes["w"])
        self.progress("write handshakes in cycles %d and %d, read in cycle %d, read 0x%x",
                      handshakes["aw"], handshakes["w"], handshakes["ar"], value)
        if handshakes["ar"] <= written:
            assert value == 0x7F, \
                f"read taken with the write returned 0x{value:x}, expected the old value 0x7f"
        else:
            assert value in (0x7F, 0x55), f"concurrent read returned 0x{value:x}"
        assert await self.axil.read(regs.IRQ_ENABLE) == 0x55

    async def watch_handshakes(self, handshakes):
        """Record the core cycle of the first AW, W and AR handshake from now."""
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk)
            cycle = int(dut.core_cycles.value)
            for name in ("aw", "w", "ar"):
                if name not in handshakes and int(getattr(dut, f"s_axil_{name}valid").value) \
                        and int(getattr(dut, f"s_axil_{name}ready").value):
                    handshakes[name] = cycle


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class CommandFifoFill(HostTest):
    """A full events ring holds the dispatcher, the FIFO fills and the 33rd push gets SLVERR."""

    rings_log2 = (10, 8, 4, 1)

    async def body(self):
        await self.bring_up()
        self.events.consume = False
        accepted = 0
        level_before = None
        for attempt in range(300):
            status = await self.axil.read(regs.CMD_STATUS)
            level_before = status & 0x3F
            resp = await self.axil.push(commands.Command(0xEE))
            if resp != AxiResp.OKAY:
                break
            accepted += 1
        else:
            raise AssertionError("300 pushes were all accepted")
        assert resp == AxiResp.SLVERR, f"full FIFO answered {resp}"
        assert level_before == 32, f"push refused at FIFO level {level_before}"
        status = await self.axil.read(regs.STATUS)
        assert (status >> 2) & 0x3F == 32 and status & 2, f"STATUS 0x{status:08x} with a full FIFO"
        self.progress("%d pushes accepted, the next one at level 32 got SLVERR", accepted)

        # Refuse a second push and count both
        assert await self.axil.push(commands.Command(0xEE)) == AxiResp.SLVERR
        assert await self.axil.read(regs.ERR_STATUS) >> regs.ERR_CMD_OVERFLOW & 1
        assert await self.axil.read(regs.CMD_OVERFLOW_COUNT) == 2
        assert await self.axil.read(regs.CMD_OVERFLOW_COUNT) == 0, "CMD_OVERFLOW_COUNT is not read-clear"

        # Free the events ring and check every accepted command is rejected once, in order
        self.events.consume = True
        found = await self.reject_events(accepted, timeout_cycles=400_000)
        numbers = [r.fields()["number"] for r in found]
        assert numbers == list(range(accepted)), f"command numbers {numbers[:8]}..."
        causes = {r.fields()["cause"] for r in found}
        assert causes == {regs.BAD_OPCODE}, f"causes {causes}"
        assert await self.axil.read(regs.CMD_REJECT_COUNT) == accepted
        status = await self.axil.wait_dispatcher_idle()
        assert status >> 16 == accepted, f"next command number {status >> 16}, expected {accepted}"
        self.progress("all %d commands rejected in order after the events ring drained", accepted)


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class RejectedCommands(HostTest):
    """Unknown opcodes, bad channels and arguments, absent units and channel states."""

    async def run_plan(self, plan):
        """Push each (command, cause) and check the rejections; cause None means accepted."""
        first = (await self.axil.read(regs.CMD_STATUS)) >> 16
        for command, _ in plan:
            await self.command(command)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        seen = {r.fields()["number"]: r.fields() for r in self.events.records if rejected(r)}
        wrong = []
        for k, (command, cause) in enumerate(plan):
            got = seen.get(first + k)
            if cause is None and got is not None:
                wrong.append(f"{command.name} #{first + k} rejected with cause {got['cause']}")
            elif cause is not None and (got is None or got["cause"] != cause
                                        or got["opcode"] != command.opcode):
                wrong.append(f"{command.name} #{first + k}: expected cause {cause}, seen {got}")
        assert not wrong, "; ".join(wrong)
        return sum(1 for _, cause in plan if cause is not None)

    async def body(self):
        await self.bring_up()
        start = 1 << 40
        # A command of a unit that the build leaves out is absent before its argument is checked
        weil_fault = regs.BAD_ARGUMENT if self.has_weil else regs.UNIT_ABSENT
        weil_code = None if self.has_weil else regs.UNIT_ABSENT
        plan = [
            (commands.Command(0x00), regs.BAD_OPCODE),
            (commands.Command(0x0E), regs.BAD_OPCODE),
            (commands.Command(0xFF), regs.BAD_OPCODE),
            (commands.chan_code(105, SHORT_CODE), regs.BAD_CHANNEL),
            (commands.chan_start(104, 0, 0, FAST_RATE, 0, 0, start), regs.BAD_CHANNEL),
            (commands.chan_start(127, 0, 0, FAST_RATE, 0, 0, start), regs.BAD_CHANNEL),
            (commands.chan_stop(110), regs.BAD_CHANNEL),
            (commands.chan_update(104, carrier_rate=1), regs.BAD_CHANNEL),
            (commands.chan_start(3, 0, 0, FAST_RATE, 0, 0, start), regs.NO_CODE),
            (commands.chan_update(3, carrier_rate=1), regs.CHANNEL_IDLE),
            (commands.chan_code(3, codes.lfsr(5, 0x12, 0x1F, length=1)), regs.BAD_ARGUMENT),
            (commands.chan_code(3, codes.CodeDef(codes.CODE_LFSR, 31, a_stages=18, a_taps=1,
                                                 a_init=1)), regs.BAD_ARGUMENT),
            (commands.chan_code(3, codes.weil(10223, 5, 100)), weil_code),
            (commands.chan_code(3, codes.mem(0, 1023)), weil_code),
            (commands.chan_code(3, SHORT_CODE), None),
            (commands.chan_start(3, 0, 0, FAST_RATE, 0, 31, start), regs.BAD_ARGUMENT),
            (commands.chan_start(3, 0, 0, 1 << 31, 0, 0, start), regs.BAD_ARGUMENT),
            (commands.chan_start(3, 0, 0, FAST_RATE, 0, 0, start, dump_periods=0),
             regs.BAD_ARGUMENT),
            (commands.epoch(100, 0), regs.BAD_ARGUMENT),
            (commands.pps(start, phase=13), regs.BAD_ARGUMENT),
            (commands.secondary_load(0, 0x1000, 2049), regs.BAD_ARGUMENT),
            (commands.code_load(0, 0x2000, 0), weil_fault),
            (commands.legendre_build(0, 5), weil_fault),
        ]
        if self.num_bands == 1:
            plan.append((commands.chan_start(3, 1, 0, FAST_RATE, 0, 0, start), regs.UNIT_ABSENT))
        count = await self.run_plan(plan)
        assert await self.axil.read(regs.CMD_REJECT_COUNT) == count
        err = await self.axil.read(regs.ERR_STATUS)
        assert err >> regs.ERR_CMD_REJECTED & 1, f"ERR_STATUS 0x{err:x} misses command rejected"
        await self.axil.write_ok(regs.IRQ_ENABLE, 1 << regs.IRQ_ERROR)
        assert await self.axil.read(regs.IRQ_STATUS) >> regs.IRQ_ERROR & 1
        assert int(self.dut.irq.value) == 1, "irq_o low with an enabled error"
        await self.axil.write_ok(regs.ERR_STATUS, 0xFFFF_FFFF)
        await self.axil.write_ok(regs.IRQ_STATUS, 0xFFFF_FFFF)
        await ClockCycles(self.dut.core_clk, 4)
        assert await self.axil.read(regs.ERR_STATUS) == 0
        assert int(self.dut.irq.value) == 0, "irq_o stays high after clearing"
        self.progress("%d commands rejected with the specified causes", count)

        # Commands on a running channel: busy, and the units this build leaves out
        now = await self.sample_count()
        plan = [
            (commands.chan_start(3, 0, 0, FAST_RATE, 0, 0, now + 2048), None),
            (commands.chan_start(3, 0, 0, FAST_RATE, 0, 0, now + 4096), regs.CHANNEL_BUSY),
            (commands.chan_loop(3, [0] * 6), None if self.has_loop else regs.UNIT_ABSENT),
            (commands.secondary_search(3, 100), regs.BAD_ARGUMENT),
            (commands.chan_code(104, SHORT_CODE), None),
            (commands.acq(0, 1, 17, -1000, 500, 5, 1023), regs.BAD_ARGUMENT),
        ]
        count = await self.run_plan(plan)
        rejects = await self.axil.read(regs.CMD_REJECT_COUNT)
        assert rejects == count, f"CMD_REJECT_COUNT {rejects} after {count} more rejections"
        self.progress("%d more rejections on a running channel", count)


@pyuvm.test(timeout_time=6000, timeout_unit="us")
class RingWrap(HostTest):
    """Every ring wraps several times with consecutive sequence numbers."""

    rings_log2 = (2, 2, 1, 2)

    async def body(self):
        await self.bring_up()
        for channel in (0, 14, 27):
            await self.start_fast_channel(channel)
        start = await self.sample_count()
        period = 1 << 7
        first = start + START_LEAD + 64
        await self.command(commands.epoch(period, first))
        for _ in range(12):
            await self.axil.push(commands.Command(0xEE))
        await self.wait_count(first + 4 * period)
        for ring in self.rings:
            await ring.drain()
        counts = [len(ring.records) for ring in self.rings]
        self.progress("records per ring (dump, meas, acq, event): %s", counts)
        for ring, size in zip(self.rings, self.rings_log2):
            ring.check()
            if ring.ring != regs.RING_ACQ:
                assert len(ring.records) >= 3 << size, \
                    f"{regs.RING_NAMES[ring.ring]} ring wrote {len(ring.records)} records, too few to wrap"
        await self.check_dumps()

        # Wrap the acquisition ring three times with jobs that find no snapshot held
        await self.command(commands.chan_code(104, SHORT_CODE))
        number = (await self.axil.read(regs.CMD_STATUS)) >> 16
        jobs = list(range(1, (3 << self.rings_log2[regs.RING_ACQ]) + 1))
        for job in jobs:
            await self.command(commands.acq(0, 1, 1, -1000, 500, 5, 1023, job_id=job,
                                            capture=False))
        await self.axil.wait_dispatcher_idle()
        ring = self.rings[regs.RING_ACQ]
        for _ in range(100):
            await ring.poll_once()
            if len(ring.records) >= len(jobs):
                break
            await ClockCycles(self.dut.core_clk, 256)
        await ring.drain()
        await self.events.drain()
        refusal = [r for r in self.events.records if rejected(r) and r.fields()["number"] >= number]
        assert not refusal, f"ACQ rejected with cause {refusal[0].fields()['cause']}: " \
                            "the acquisition ring cannot be exercised"
        engine = acq.AcqEngine()
        want = [engine.run(job, 0, 1, 1, -1000, 500, 5, codes.code_chips(SHORT_CODE), 1023, k)
                for k, job in enumerate(jobs)]
        got = [r.encode() for r in ring.records]
        assert got == [w.encode() for w in want], \
            f"acquisition records {[(r.job_id, r.status) for r in ring.records]}, expected " \
            f"jobs {jobs} rejected at start"
        done = [r.word1 for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        assert done == [w.done_event().word1 for w in want], \
            f"ACQ_DONE word 1 {[hex(w) for w in done]}"
        ring.check()
        self.progress("%d acquisition records through a ring of %d, as the model", len(got),
                      1 << self.rings_log2[regs.RING_ACQ])


@pyuvm.test(timeout_time=6000, timeout_unit="us")
class RingFullAndRecovery(HostTest):
    """A full dump ring stalls only itself, reports, counts lost copies and recovers."""

    rings_log2 = (2, 8, 4, 6)

    async def body(self):
        await self.bring_up()
        self.dumps.consume = False
        self.dumps.allow_seq_gaps = True
        await self.start_fast_channel(0)
        await self.start_fast_channel(13, band=1 if self.num_bands > 1 else 0)
        full = await self.wait_event(lambda r: r.event_type == records.EV_RING_FULL, 400_000)
        assert full.fields()["ring"] == regs.RING_DUMP
        first_full = full.sample_count
        status = await self.axil.read(regs.STATUS)
        assert status >> (8 + regs.RING_DUMP) & 1, f"STATUS 0x{status:x} without dump ring full"
        write_index = await self.dumps.read_write_index()
        assert write_index == 4, f"write index {write_index} with a 4-record ring never read"
        self.progress("dump ring full at write index %d", write_index)

        # Other rings keep working
        await self.axil.push(commands.Command(0xEE))
        await self.wait_event(rejected)

        # Overflow the ring queue until copies are lost. The ring stayed full, so it became full
        # once.
        await self.wait_event(lambda r: r.event_type == records.EV_DUMP_COPY_LOST, 600_000)
        err = await self.axil.read(regs.ERR_STATUS)
        assert err >> regs.ERR_DUMP_COPY_LOST & 1, f"ERR_STATUS 0x{err:x}"
        await self.events.poll_once()
        fulls = [r.sample_count for r in self.events.records if r.event_type == records.EV_RING_FULL
                 and r.fields()["ring"] == regs.RING_DUMP]
        assert fulls == [first_full], f"RING_FULL events of the full dump ring at samples {fulls}"
        self.dumps.consume = True
        await self.dumps.poll_once()
        await self.wait_samples(500)
        await self.dumps.drain()
        status = await self.axil.read(regs.STATUS)
        assert not status >> (8 + regs.RING_DUMP) & 1, "ring full bit stays set after draining"

        # Lost copies show up as gaps in each channel's sequence, counted in CHAN_LOSS, and raise
        # one DUMP_COPY_LOST, because ERR_STATUS[5] stays set
        for channel in (0, 13):
            seen = [r.seq for r in self.dumps.records if r.channel == channel]
            gaps = sum(b - a - 1 for a, b in zip(seen, seen[1:]))
            loss = await self.axil.read(regs.chan_loss(channel))
            assert loss >> 16 == gaps, f"channel {channel}: CHAN_LOSS copies {loss >> 16}, gaps {gaps}"
            assert loss & 0xFFFF == 0, f"channel {channel} lost dumps in its slice"
            self.scoreboard.excused |= {(channel, seq) for a, b in zip(seen, seen[1:])
                                        for seq in range(a + 1, b)}
            self.progress("channel %d: %d copies lost and counted", channel, gaps)
        await self.events.drain()
        copies = [r for r in self.events.records if r.event_type == records.EV_DUMP_COPY_LOST]
        assert len(copies) == 1, f"{len(copies)} DUMP_COPY_LOST events with ERR_STATUS[5] held"

        # The copies that were written are bit-exact
        await self.check_dumps()


class RingErrorTest(HostTest):
    """SLVERR or DECERR in the middle of one record."""

    ring_under_test = regs.RING_DUMP
    resp = AxiResp.SLVERR
    rings_log2 = (3, 8, 4, 5)

    async def body(self):
        await self.bring_up()
        ring = self.rings[self.ring_under_test]
        slot = 2
        size = ring.record_bytes
        low = ring.slot_address(slot) + size // 2
        self.mem.error_region(low, low + 8, self.resp)
        failed_index = slot
        ring.failed.add(failed_index)
        if self.ring_under_test == regs.RING_DUMP:
            await self.start_fast_channel(0)
            self.scoreboard.excused.add((0, failed_index))
        else:
            for _ in range(6):
                await self.axil.push(commands.Command(0xEE))
        for _ in range(2000):
            await ring.poll_once()
            if ring.write_index > failed_index + 2:
                break
            await ClockCycles(self.dut.core_clk, 128)
        else:
            raise AssertionError(f"ring stopped at write index {ring.write_index}")
        self.mem.clear_errors()
        fails = await self.axil.read(ring.reg(regs.RING_FAIL_COUNT))
        last = await self.axil.read(ring.reg(regs.RING_LAST_FAIL))
        err = await self.axil.read(regs.ERR_STATUS)
        assert fails == 1, f"RING_FAIL_COUNT {fails}"
        assert last == failed_index, f"RING_LAST_FAIL {last}, expected {failed_index}"
        assert err >> (regs.ERR_RING_WRITE + self.ring_under_test) & 1, f"ERR_STATUS 0x{err:x}"
        seqs = [r.ring_seq for r in ring.records]
        assert failed_index not in seqs and seqs[:failed_index] == list(range(failed_index))
        self.progress("record %d failed with %s, skipped and counted", failed_index, self.resp.name)

        # Keep the ring moving after the failure
        await self.wait_samples(500)
        await self.events.drain()
        errors = [r for r in self.events.records if r.event_type == records.EV_RING_ERROR]
        if self.ring_under_test == regs.RING_EVENT:
            assert not errors, f"{len(errors)} RING_ERROR events for the events ring itself"
        else:
            assert len(errors) == 1, f"{len(errors)} RING_ERROR events"
            f = errors[0].fields()
            assert f["ring"] == self.ring_under_test and f["index"] == failed_index
            assert f["decerr"] == (self.resp == AxiResp.DECERR)
        if self.ring_under_test == regs.RING_DUMP:
            await self.check_dumps()


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class DumpRingSlverr(RingErrorTest):
    pass


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class DumpRingDecerr(RingErrorTest):
    resp = AxiResp.DECERR


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class EventRingSlverr(RingErrorTest):
    ring_under_test = regs.RING_EVENT


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class EventRingDecerr(RingErrorTest):
    ring_under_test = regs.RING_EVENT
    resp = AxiResp.DECERR


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class EventsFullDuringFault(HostTest):
    """Six dump-ring failures with the events ring full: the first RING_ERROR waits and arrives
    once the ring drains, at most three are held, and every other one is counted as lost."""

    rings_log2 = (3, 8, 4, 1)
    failing = 6

    async def body(self):
        await self.bring_up()
        await self.start_fast_channel(0)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        self.events.consume = False
        for _ in range(300):
            if await self.axil.push(commands.Command(0xEE)) == AxiResp.SLVERR:
                break
        else:
            raise AssertionError("the command FIFO never filled")
        assert await self.events.read_write_index() == self.events.read_index + 2, \
            "events ring did not fill"
        await self.axil.read(regs.EVENTS_LOST_COUNT)

        # Fail dump records 1 to 6 while the stalled dispatcher keeps the events queue full
        indexes = list(range(1, self.failing + 1))
        for index in indexes:
            low = self.dumps.slot_address(index)
            self.mem.error_region(low + 8, low + 16, AxiResp.SLVERR)
            self.dumps.failed.add(index)
        for _ in range(2000):
            await self.dumps.poll_once()
            if self.dumps.write_index > indexes[-1]:
                break
            await ClockCycles(self.dut.core_clk, 128)
        self.mem.clear_errors()
        assert await self.axil.read(self.dumps.reg(regs.RING_FAIL_COUNT)) == self.failing
        assert await self.axil.read(self.dumps.reg(regs.RING_LAST_FAIL)) == indexes[-1]
        err = await self.axil.read(regs.ERR_STATUS)
        assert err >> (regs.ERR_RING_WRITE + regs.RING_DUMP) & 1, f"ERR_STATUS 0x{err:x}"
        lost = await self.axil.read(regs.EVENTS_LOST_COUNT)

        # The ring writer's own events pass a two-event buffer and a one-deep slot for each kind
        # and ring, so the first error waits, at most three wait, and the rest are counted lost
        self.events.consume = True
        await self.axil.wait_dispatcher_idle(timeout_cycles=400_000)
        await self.events.drain()
        errors = [r.fields() for r in self.events.records if r.event_type == records.EV_RING_ERROR]
        delivered = [e["index"] for e in errors]
        self.progress("EVENTS_LOST_COUNT %d, ERR_STATUS 0x%x, RING_ERROR events for records %s",
                      lost, err, delivered)
        assert all(e["ring"] == regs.RING_DUMP and not e["decerr"] for e in errors), errors
        assert delivered[:1] == [1] and delivered == sorted(set(delivered)) \
            and set(delivered) <= set(indexes), f"RING_ERROR events for records {delivered}"
        assert len(delivered) <= 3 and lost == self.failing - len(delivered), \
            f"{len(delivered)} RING_ERROR events delivered and EVENTS_LOST_COUNT {lost} of " \
            f"{self.failing} failures"
        assert err >> regs.ERR_EVENTS_LOST & 1, f"ERR_STATUS 0x{err:x} without the events-lost bit"


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class WriteIndexOrder(HostTest):
    """Under random backpressure the published index never runs ahead of the records."""

    rings_log2 = (3, 8, 4, 6)

    async def body(self):
        self.mem.seed(self.seed)
        await self.bring_up()
        self.mem.backpressure("random")
        for channel in (0, 1, 13, 26, 39):
            await self.start_fast_channel(channel)
        await self.wait_samples(START_LEAD + 450)
        await self.dumps.drain()
        copies = len(self.dumps.copy_values)
        assert copies > 4, f"only {copies} write-index copies written"
        assert self.dumps.copy_values[-1] == self.dumps.write_index
        self.dumps.check()
        await self.check_dumps()
        self.progress("%d records and %d index copies in order", len(self.dumps.records), copies)


@pyuvm.test(timeout_time=4000, timeout_unit="us")
class Coalescing(HostTest):
    """IRQ_STATUS ring bits set on a record count or a timeout, whichever comes first."""

    async def body(self):
        await self.bring_up()
        event_bit = 1 << regs.RING_EVENT
        await self.events.drain()
        await self.axil.write_ok(self.events.reg(regs.RING_COALESCE), 3)
        await self.axil.write_ok(regs.IRQ_STATUS, 0xF)
        await self.axil.write_ok(regs.IRQ_ENABLE, event_bit)
        for k in range(1, 7):
            await self.axil.push(commands.Command(0xEE))
            await self.wait_event(lambda r, k=k: rejected(r) and r.fields()["number"] == k - 1)
            await ClockCycles(self.dut.core_clk, 20)
            status = await self.axil.read(regs.IRQ_STATUS)
            expect = k % 3 == 0
            assert bool(status & event_bit) == expect, f"after {k} records IRQ_STATUS 0x{status:x}"
            assert int(self.dut.irq.value) == expect
            if expect:
                await self.axil.write_ok(regs.IRQ_STATUS, event_bit)
        self.progress("count threshold of 3 sets the bit on every third record")

        # A lone record waits for the timeout of 2 x 256 cycles
        await self.axil.write_ok(self.events.reg(regs.RING_COALESCE), 2 << 16 | 100)
        await self.axil.push(commands.Command(0xEE))
        await self.wait_event(lambda r: rejected(r) and r.fields()["number"] == 6, poll=16)
        published = int(self.dut.core_cycles.value)
        while not await self.axil.read(regs.IRQ_STATUS) & event_bit:
            await ClockCycles(self.dut.core_clk, 8)
            assert int(self.dut.core_cycles.value) - published < 2000, "timeout never fired"
        waited = int(self.dut.core_cycles.value) - published
        assert 512 - 40 <= waited <= 512 + 100, f"bit set {waited} cycles after the record"
        self.progress("timeout fired %d cycles after the record was seen", waited)


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class StopThenStart(HostTest):
    """A CHAN_START right behind the CHAN_STOP of its channel finds the channel stopped."""

    async def body(self):
        await self.bring_up()
        channels = (0, 12, 103)
        for channel in channels:
            await self.start_fast_channel(channel)
        await self.wait_samples(2 * START_LEAD)
        first = (await self.axil.read(regs.CMD_STATUS)) >> 16
        for channel in channels:
            now = await self.sample_count()
            start = commands.chan_start(channel, 0, 0, FAST_RATE, 0, 0, now + START_LEAD)

            # Share the start's argument words, so that the two opcode writes follow each other
            await self.axil.push_ok(commands.Command(commands.OP_CHAN_STOP, start.args))
            await self.axil.push_ok(start)
            self.progress("channel %d: CHAN_STOP and CHAN_START pushed back to back", channel)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        refused = [r.fields() for r in self.events.records
                   if rejected(r) and r.fields()["number"] >= first]
        assert not refused, f"restarts refused: {refused}"
        for channel in channels:
            status = await self.axil.read(regs.chan_status(channel))
            assert status & 1, f"channel {channel} not active after its restart"
        self.progress("%d channels restarted right behind their stops", len(channels))



# Band statistics: windows of 256 samples over a player of 256 words, so that every window holds
# each word once whatever its alignment while DC removal is off
STAT_LOG2 = 8
STAT_WINDOW = 1 << STAT_LOG2
STAT_WINDOWS_SETTLE = 3

# Samples between SAMPLE_COUNT and the front end's view of a register write or read, allowed on
# either side where a register changes as samples arrive
REG_MARGIN = 6
POLL_SAMPLES = 120

# Drops: a dump every 8 periods of 31 chips (620 samples), an epoch every 500 samples, and register
# reads of the drop counts at least 150 samples from every boundary and epoch
DROP_CHANNEL = 5
DROP_DUMP_PERIODS = 8
DROP_START_LEAD = 300
EPOCH_PERIOD = 500
EPOCH_OFFSET = 250
FIRST_READ = 1000
SECOND_READ = 2100
READ_CLEARANCE = 100
SHORT_CHIPS_PER_MS = 9 * 31
EV_RING_DISABLED = 0x25


def band_registers(band):
    return (regs.fe_agc_mag(band), regs.fe_agc_sat(band), regs.fe_dc(band))


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class BandTwoRegisters(HostTest):
    """Band 2's AGC and DC registers and its DC-removal bit against the model, polled while every
    ring has dropped records counted, whose drop counts must read intact."""

    async def body(self):
        await self.bring_up(samples=self.statistics_words())
        self.model = Block(num_bands=self.num_bands, has_weil=bool(self.has_weil),
                           has_loop=bool(self.has_loop))
        self.polls = []
        self.jobs = []
        await self.statistics_without_dc()
        await self.disable_rings()
        enable = await self.enable_band_two_dc()

        # Produce drops on every ring, with the band registers polled throughout
        start = await self.start_drops()
        await self.poll_until(start + FIRST_READ)
        first = await self.read_drop_counts()
        await self.push_model(commands.Command(0xEE))
        await self.queue_rejected_job()
        await self.poll_until(start + SECOND_READ)
        second = await self.read_drop_counts()
        third = await self.read_drop_counts()
        self.progress("drop counts %s, then %s after %d band polls, then %s", first[2], second[2],
                      len(self.polls), third[2])

        self.run_model(second[1] + 1)
        self.check_drops(None, first, start)
        self.check_drops(first, second, start)
        assert third[2] == [0] * 4, f"RING_DROP_COUNT reads {third[2]} right after a read"
        self.check_polls(enable, second[1])

    def statistics_words(self):
        """Band 0 uniform, band 1 mostly at the rails, band 2 offset by +4 and -3."""
        rng = np.random.default_rng(self.seed)
        n = STAT_WINDOW
        i0, q0 = rng.integers(-8, 8, n), rng.integers(-8, 8, n)
        i1, q1 = rng.choice([-8, 7, 0, 1], n), rng.choice([-8, 7, -1, 2], n)
        i2 = np.clip(np.round(rng.normal(4, 2, n)), -8, 7)
        q2 = np.clip(np.round(rng.normal(-3, 2.5, n)), -8, 7)
        return frontend.sample_words(i0, q0, i1, q1, None, i2, q2)

    async def push_model(self, command):
        """Push a command and replay it into the model's dispatcher at the count read before."""
        at = await self.sample_count()
        await self.command(command)
        self.model.command(at, command)

    def run_model(self, end):
        first = self.model.count
        bands = [self.harness.samples(first, end - first, band) for band in range(3)]
        self.model.run(*bands[0], *bands[1], None, *bands[2])

    async def write_fe_ctrl(self, value):
        """Write FE_CTRL and return the counts read before and after the write."""
        before = await self.sample_count()
        await self.axil.write_ok(regs.FE_CTRL, value)
        after = await self.sample_count()
        self.run_model(before)
        self.model.set_fe_ctrl(value)
        seen = await self.axil.read(regs.FE_CTRL)
        want = self.model.register(regs.FE_CTRL)
        assert seen == want, \
            f"FE_CTRL reads 0x{seen:08x} after writing 0x{value:08x}, model 0x{want:08x}"
        return before, after

    async def statistics_without_dc(self):
        """Every band's window sums exactly as the model gives them, with DC removal off."""
        await self.write_fe_ctrl(STAT_LOG2 << 8)
        now = await self.sample_count()
        await self.wait_count(now + STAT_WINDOWS_SETTLE * STAT_WINDOW)
        seen = {address: await self.axil.read(address)
                for band in range(3) for address in band_registers(band)}
        self.run_model(await self.sample_count())
        self.statistics = {address: self.model.register(address) for address in seen}
        wrong = [f"0x{a:03x}: 0x{v:x} (model 0x{self.statistics[a]:x})"
                 for a, v in seen.items() if v != self.statistics[a]]
        assert not wrong, "band registers: " + ", ".join(wrong)
        self.progress("band statistics as the model: %s",
                      ", ".join(f"0x{a:03x}=0x{v:x}" for a, v in seen.items()))
        lacking = [a for band in range(self.num_bands, 3) for a in band_registers(band)]
        assert all(seen[a] == 0 for a in lacking), "a band that the build lacks has statistics"
        assert all(seen[regs.fe_agc_mag(band)] for band in range(self.num_bands))

    async def disable_rings(self):
        """Disable the dump, measurement and acquisition rings, then the events ring once it has
        written their RING_DISABLED events."""
        for ring in self.rings:
            ring.enabled = False
        for ring in self.rings[:3]:
            await self.axil.write_ok(ring.reg(regs.RING_CTRL),
                                     ring.size_log2 << 1 | ring.copy_offset << 16)
        await self.events.drain()
        disabled = [r for r in self.events.records if r.event_type == EV_RING_DISABLED]
        assert len(disabled) == 3, f"{len(disabled)} RING_DISABLED events for three disables"
        await self.axil.write_ok(self.events.reg(regs.RING_CTRL),
                                 self.events.size_log2 << 1 | self.events.copy_offset << 16)

    async def enable_band_two_dc(self):
        window = await self.write_fe_ctrl(STAT_LOG2 << 8 | 1 << 2)
        self.progress("DC removal of band 2 enabled between samples %d and %d", *window)
        return window

    async def start_drops(self):
        """A channel with a dump every 620 samples, epochs, rejected commands and jobs rejected at
        start, every record of which a disabled ring drops."""
        start = await self.sample_count() + DROP_START_LEAD
        await self.push_model(commands.chan_code(DROP_CHANNEL, SHORT_CODE))
        await self.push_model(commands.chan_start(DROP_CHANNEL, 0, 0, FAST_RATE, 0, 0, start,
                                                  dump_periods=DROP_DUMP_PERIODS))
        await self.push_model(commands.epoch(EPOCH_PERIOD, start + EPOCH_OFFSET))
        await self.push_model(commands.chan_code(regs.ACQ_CHANNEL, SHORT_CODE))
        for _ in range(2):
            await self.push_model(commands.Command(0xEE))
            await self.queue_rejected_job()
        return start

    async def queue_rejected_job(self):
        """A search with no snapshot held, which ends at once with status 1."""
        self.jobs.append(await self.sample_count())
        await self.push_model(commands.acq(0, 1, 1, 0, 500, 1, SHORT_CHIPS_PER_MS, capture=False,
                                           job_id=len(self.jobs)))

    async def poll_bands(self):
        before = await self.sample_count()
        values = {address: await self.axil.read(address)
                  for band in range(3) for address in band_registers(band)}
        after = await self.sample_count()
        self.polls.append((before, after, values))

    async def poll_until(self, target):
        while await self.sample_count() < target:
            await self.poll_bands()
            await self.wait_samples(POLL_SAMPLES)

    async def read_drop_counts(self):
        before = await self.sample_count()
        counts = [await self.axil.read(regs.ring_drop_count(ring)) for ring in range(4)]
        after = await self.sample_count()
        return before, after, counts

    def check_drops(self, previous, current, start):
        """Each count holds every record dropped since the previous read, as the model gives
        them: dumps and measurements of the channel, acquisition records, and the events of
        rejections, epochs and searches."""
        low = previous[1] if previous else 0
        high = current[0]
        dumps = [d.boundary_count for d in self.model.dumps[DROP_CHANNEL]]
        measurements = [m.count for m in self.model.measurements[DROP_CHANNEL]]
        events = [e.sample_count for e in self.model.events]
        epochs = [e.sample_count for e in self.model.events if e.event_type == records.EV_EPOCH]

        # Keep the records that no command paces clear of the read
        near = [c for c in dumps + measurements + epochs
                if high - READ_CLEARANCE <= c <= current[1] + READ_CLEARANCE]
        assert not near, f"records near the read at samples {high} to {current[1]}: {near}"
        jobs = [c for c in self.jobs if low <= c < high]
        want = [sum(low <= c < high for c in dumps), sum(low <= c < high for c in measurements),
                len(jobs), sum(low <= c < high for c in events) + len(jobs)]
        assert all(want), f"the drop plan leaves a ring without drops: {want}"
        assert current[2] == want, \
            f"RING_DROP_COUNT read {current[2]} at sample {high}, model {want}"

    def check_polls(self, enable, end):
        """Bands 0 and 1 keep their statistics and no DC estimate. Band 2's registers must fit
        one sample at which DC removal took effect, with each read inside its window."""
        for before, after, values in self.polls:
            for band in range(2):
                mag, sat, dc = band_registers(band)
                seen = (values[mag], values[sat], values[dc])
                want = (self.statistics[mag], self.statistics[sat], 0)
                assert seen == want, f"band {band} at sample {before}: {seen}, model {want}"
        reads = [(before, after, [values[a] for a in band_registers(2)])
                 for before, after, values in self.polls]
        if self.num_bands < 3:
            assert all(v == [0, 0, 0] for _, _, v in reads), "band 2 reads nonzero"
            return
        first = enable[0] - REG_MARGIN - 2 * STAT_WINDOW - REG_MARGIN
        i, q = self.harness.samples(first, end + REG_MARGIN - first, 2)
        fitting = [e for e in range(enable[0] - REG_MARGIN, enable[1] + REG_MARGIN + 1)
                   if self.band_two_fits(i, q, first, e, reads)]
        dc = [v[2] for _, _, v in reads]
        self.progress("%d polls of band 2 fit DC removal from sample %s on; FE_DC_B2 went from "
                      "0x%04x to 0x%04x", len(reads), fitting, dc[0], dc[-1])
        assert fitting, "no start of band 2's DC removal fits the polled registers"
        assert dc[-1] >> 8 & 0x80 and 0 < dc[-1] & 0xFF < 0x80, \
            f"FE_DC_B2 0x{dc[-1]:04x} shows no estimate of the offsets"

    @staticmethod
    def band_two_fits(i, q, first, enable, reads):
        """Whether DC removal from sample enable on gives every read: the estimate after a sample
        within the read's window, and window sums of one whose last sample lies within it."""
        k = enable - first
        yi, di = frontend.dc_trace(i[k:])
        yq, dq = frontend.dc_trace(q[k:])
        yi, yq = np.concatenate([i[:k], yi]), np.concatenate([q[:k], yq])
        held = np.zeros(k, dtype=np.int64)
        dc = (np.concatenate([held, di]) & 0xFF) | (np.concatenate([held, dq]) & 0xFF) << 8
        magnitude = np.concatenate([[0], np.cumsum(np.abs(yi) + np.abs(yq))])
        saturated = np.concatenate([[0], np.cumsum(np.isin(yi, (-8, 7)).astype(np.int64)
                                                   + np.isin(yq, (-8, 7)))])
        for before, after, (mag, sat, estimate) in reads:
            low, high = before - REG_MARGIN - first, after + REG_MARGIN - first
            if estimate not in set(dc[max(low, 0):high + 1].tolist()):
                return False
            ends = np.arange(max(low - STAT_WINDOW + 1, STAT_WINDOW), high + 2)
            if mag not in set((magnitude[ends] - magnitude[ends - STAT_WINDOW]).tolist()):
                return False
            if sat not in set((saturated[ends] - saturated[ends - STAT_WINDOW]).tolist()):
                return False
        return True
@pyuvm.test(timeout_time=3000, timeout_unit="us")
class ReservedArgumentBits(HostTest):
    """A channel started and an acquisition queued with every reserved argument bit set track and
    report as the model does with those bits clear."""

    async def push_reserved(self, command):
        reserved = commands.with_reserved_bits(command)
        self.progress("%s with reserved bits: %s", command.name,
                      " ".join(f"{word:08x}" for word in reserved.args))
        status = await self.command(reserved)
        return status >> 16

    async def body(self):
        await self.bring_up()
        band = self.num_bands - 1
        channel = 40

        # Start a channel on the last band, mirrored in the scoreboard from the encoded fields
        start = await self.sample_count() + START_LEAD
        settings = dict(band=band, carrier_rate=0x0123_4567, code_rate=FAST_RATE,
                        fraction=0x1234_5678, chip=7, carrier_phase=0x4000_0000, spacing=5,
                        dump_periods=2)
        first = await self.push_reserved(commands.chan_code(channel, SHORT_CODE))
        await self.push_reserved(commands.chan_start(channel, start_count=start, **settings))
        self.scoreboard.start(channel, SHORT_CODE, start, **settings)

        # Queue a job on the held snapshot, which finds none and is rejected at start
        job = dict(band=band, coh=2, noncoh=3, first_bin_hz=-1500, step_hz=250, bins=7,
                   chips_per_ms=1023, job_id=0x3C)
        await self.push_reserved(commands.chan_code(regs.ACQ_CHANNEL, SHORT_CODE))
        await self.push_reserved(commands.acq(capture=False, **job))
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        refused = [r.fields() for r in self.events.records
                   if rejected(r) and r.fields()["number"] >= first]
        assert not refused, f"commands with reserved bits rejected: {refused}"

        # Compare the acquisition record and its event with the model
        ring = self.rings[regs.RING_ACQ]
        for _ in range(100):
            await ring.poll_once()
            if ring.records:
                break
            await ClockCycles(self.dut.core_clk, 256)
        await self.events.drain()
        want = acq.AcqEngine().run(job["job_id"], band, job["coh"], job["noncoh"],
                                   job["first_bin_hz"], job["step_hz"], job["bins"],
                                   codes.code_chips(SHORT_CODE), job["chips_per_ms"])
        got = [r.encode() for r in ring.records]
        assert got == [want.encode()], \
            f"acquisition records {[(r.job_id, r.status, r.bins) for r in ring.records]}, " \
            f"model job {want.job_id} status {want.status} bins {want.bins}"
        done = [r.word1 for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        assert done == [want.done_event().word1], f"ACQ_DONE word 1 {[hex(w) for w in done]}"
        self.progress("acquisition record of job 0x%x as the model", job["job_id"])

        # Compare the channel's dumps with the model
        dump_samples = -(-settings["dump_periods"] * SHORT_CODE.length * 2**32 // FAST_RATE)
        await self.wait_count(start + 5 * dump_samples)
        compared = await self.check_dumps()
        assert compared >= 4, f"only {compared} dumps of channel {channel} compared"
