# Top-level tests of ring disable

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import regs
from env.env import AzTest
from azmodel import codes, commands, records

RING_DROP_COUNT = 0x0A0
EV_RING_DISABLED = 0x25
DUMP_LOG2 = 8
RECORD_BYTES = regs.RECORD_BYTES[0]
COPY_OFFSET = 0x8000
REJECTED = 14
BAD_OPCODE = 0xEE
SECOND_BASE = 0x0050_0000

# One channel per slice, all on one 15-chip code at 1/8 chip per sample, so eight dumps close
# on the same sample every 120 samples
CHANNELS = [14 * s for s in range(8)]
PERIOD = 120
CODE_RATE = 1 << 29
CODE = codes.lfsr(4, codes.taps_from_exponents(4, [1]), 0xB)


class RingTest(AzTest):
    rings_log2 = (DUMP_LOG2, 8, 4, 8)
    rewrite_read_index = True

    def connect_phase(self):
        super().connect_phase()
        self.issued = []
        self.lite_writes = []
        self.cycle = 0
        self.saved = []
        self.dropped = set()
        self.drop_total = 0

    async def watch(self):
        """Count core cycles and log AXI4 write bursts and AXI4-Lite write data by cycle."""
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk)
            self.cycle += 1
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                self.issued.append((self.cycle, int(dut.m_axi_awaddr.value)))
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                self.lite_writes.append((self.cycle, int(dut.s_axil_wdata.value)))

    def record_bursts(self, base, first, last):
        """Record bursts of the dump ring at base with a handshake in cycles [first, last)."""
        end = base + (RECORD_BYTES << DUMP_LOG2)
        return [(c, a) for c, a in self.issued if first <= c < last and base <= a < end]

    def hold_write_ready(self):
        channel = self.mem.ram.write_if.w_channel
        channel.clear_pause_generator()
        channel.pause = True

    def ctrl(self, enable):
        return int(enable) | DUMP_LOG2 << 1 | COPY_OFFSET << 16

    # Ring sessions

    def read_session_tail(self, ring=None, kinds=(records.REC_DUMP,)):
        """Take the records of the closing session that the monitor has not read, from memory."""
        ring = ring or self.dumps
        taken = 0
        while True:
            index = ring.read_index
            raw = bytes(self.mem.read(ring.slot_address(index), regs.RECORD_BYTES[ring.ring]))
            header = int.from_bytes(raw[:4], "little")
            if header & 0xFFFF != index & 0xFFFF or (header >> 16) & 0xFF not in kinds:
                return taken
            ring._check(index, raw)
            ring.read_index += 1
            taken += 1

    def open_session(self, base, ring=None):
        """Follow the ring from index 0 at base, as it restarts, with its slots cleared before
        it writes them again."""
        ring = ring or self.dumps
        if base == ring.base:
            self.mem.write(base, bytes(regs.RECORD_BYTES[ring.ring] << ring.size_log2))
        self.saved += ring.records
        ring.records = []
        ring.base = base
        ring.read_index = 0
        ring.write_index = 0
        ring.chan_next_seq = {}
        ring.copy_values = []
        ring.enabled = True

    async def disabled_events(self):
        await self.events.drain()
        return [r for r in self.events.records if r.event_type == EV_RING_DISABLED]

    async def body(self):
        await self.bring_up()
        cocotb.start_soon(self.watch())
        self.mem.backpressure("quarter")
        start = await self.sample_count() + 384
        await self.start_all([(channel, CODE, dict(code_rate=CODE_RATE, spacing=7))
                              for channel in CHANNELS], start)
        await self.axil.wait_dispatcher_idle()
        self.progress("channels %s dump every %d samples from sample %d", CHANNELS, PERIOD, start)
        name, gap, new_base = self.case
        await self.disable_once(name, gap, new_base, start + 4 * PERIOD)

        # Every dump that closed is written or counted as dropped
        self.scoreboard.excused |= self.dropped
        compared = await self.check_dumps(margin_samples=PERIOD)
        losses = {c: await self.axil.read(regs.chan_loss(c)) for c in CHANNELS}
        assert not any(losses.values()), f"CHAN_LOSS {losses}"
        self.progress("%d dumps written and compared with the model, %d dropped and counted",
                      compared, self.drop_total)
        assert len(self.dropped) == self.drop_total, \
            f"{len(self.dropped)} dumps missing from memory, RING_DROP_COUNT {self.drop_total}"

    async def disable_once(self, name, gap, new_base, boundary):
        """Disable the dump ring while a group of dumps waits behind a stalled write channel."""
        ring = self.dumps
        base = ring.base

        # Stall the data channel so that the group's first records are in flight and the rest queue
        await self.wait_count(boundary - 40)
        await ring.drain(quiet_polls=1)
        ring.enabled = False
        await self.axil.write_ok(regs.IRQ_STATUS, 1)
        self.hold_write_ready()
        stalled = self.cycle
        await self.wait_count(boundary + 24)

        # Disable, then enable after the gap
        if gap is None:
            first = self.axil.master.init_write(regs.ring_reg(0, regs.RING_CTRL),
                                                self.ctrl(False).to_bytes(4, "little"))
            second = self.axil.master.init_write(regs.ring_reg(0, regs.RING_CTRL),
                                                 self.ctrl(True).to_bytes(4, "little"))
            await first.wait()
            await second.wait()
        else:
            await self.axil.write_ok(regs.ring_reg(0, regs.RING_CTRL), self.ctrl(False))
            if gap:
                await self.while_disabled()
                await self.wait_count(boundary + gap)
                if new_base:
                    base = SECOND_BASE
                    await self.axil.write_ok(regs.ring_reg(0, regs.RING_BASE_LO), base)
            await self.axil.write_ok(regs.ring_reg(0, regs.RING_CTRL), self.ctrl(True))

        # Consume from index 0 again, because the write index restarts there
        if self.rewrite_read_index:
            await self.axil.write_ok(regs.ring_reg(0, regs.RING_READ_INDEX), 0)
        else:
            kept = await self.axil.read(regs.ring_reg(0, regs.RING_READ_INDEX))
            assert kept == 0, f"{name}: RING_READ_INDEX {kept} after the enable"
        reenabled = await self.sample_count()
        writes = [c for c, d in self.lite_writes if d in (self.ctrl(False), self.ctrl(True))]
        disabled, enabled = writes[-2:]
        self.progress("%s: disable written in cycle %d, enable in cycle %d (sample %d)", name,
                      disabled, enabled, reenabled)
        dropped_groups = list(range(boundary + PERIOD, reenabled, PERIOD))
        nxt = boundary + PERIOD * (1 + len(dropped_groups))
        assert reenabled + 30 < nxt and (not dropped_groups or dropped_groups[-1] + 30 < reenabled), \
            f"{name}: enable at sample {reenabled} too close to a group boundary"

        # Free the data channel: the bursts in flight complete and the ring restarts empty
        await ClockCycles(self.dut.core_clk, 8)
        self.mem.backpressure("quarter")
        await ClockCycles(self.dut.core_clk, 300)
        old_base = ring.base
        self.read_session_tail()
        old_records = ring.records
        self.open_session(base)
        in_flight = self.record_bursts(old_base, stalled, disabled + 2)
        late = self.record_bursts(old_base, disabled + 2, self.cycle)
        group = [r for r in old_records if r.boundary_count == boundary]
        self.progress("%s: %d bursts issued before the disable, %d records of the group written",
                      name, len(in_flight), len(group))
        assert in_flight and len(group) == len(in_flight), \
            f"{name}: {len(in_flight)} bursts in flight, {len(group)} records of the group written"
        assert not late, f"{name}: bursts issued after the disable {late}"

        # The queued records of the group and every later one are dropped, counted and named
        written = {r.channel for r in group}
        self.dropped |= {(c, self.seq_of(c, boundary)) for c in CHANNELS if c not in written}
        for b in dropped_groups:
            self.dropped |= {(c, self.seq_of(c, b)) for c in CHANNELS}
        count = await self.axil.read(RING_DROP_COUNT)
        again = await self.axil.read(RING_DROP_COUNT)
        queued = len(CHANNELS) - len(written)
        want = queued + len(CHANNELS) * len(dropped_groups)
        self.drop_total += count
        events = await self.disabled_events()
        self.progress("%s: RING_DROP_COUNT %d (%d groups offered while disabled), events %s",
                      name, count, len(dropped_groups), [hex(e.word1) for e in events])
        assert count == want and again == 0, \
            f"{name}: RING_DROP_COUNT {count} then {again}, expected {want} then 0"
        assert len(events) == 1, f"{name}: {len(events)} RING_DISABLED events"
        assert events[-1].word1 & 3 == 0 and events[-1].word1 >> 16 == queued, \
            f"{name}: RING_DISABLED word 1 0x{events[-1].word1:08x}, {queued} records queued"

        # The ring restarts at index 0 of its base with the next group
        await self.wait_count(nxt + 60)
        await ring.drain(quiet_polls=1)
        first = ring.records[: len(CHANNELS)]
        index = await ring.read_write_index()
        if len(first) < len(CHANNELS):
            ctrl = await self.axil.read(regs.ring_reg(0, regs.RING_CTRL))
            read = await self.axil.read(regs.ring_reg(0, regs.RING_READ_INDEX))
            count = await self.axil.read(RING_DROP_COUNT)
            status = await self.axil.read(regs.STATUS)
            err = await self.axil.read(regs.ERR_STATUS)
            self.progress("%s: RING_CTRL 0x%08x, RING_READ_INDEX %d, RING_DROP_COUNT %d, "
                          "STATUS 0x%x, ERR_STATUS 0x%x at sample %d", name, ctrl, read, count,
                          status, err, await self.sample_count())
        if not first or first[0].ring_seq != 0 or first[0].boundary_count != nxt:
            self.progress("%s: bursts after the enable at %s", name,
                          [hex(a) for c, a in self.issued if c > enabled][:12])
        assert [r.ring_seq for r in first] == list(range(len(CHANNELS))) \
            and {r.boundary_count for r in first} == {nxt} and index >= len(CHANNELS), \
            f"{name}: restarted with {[(r.ring_seq, r.channel, r.boundary_count) for r in first]}," \
            f" write index {index}, expected the group of sample {nxt} from 0"
        irq = await self.axil.read(regs.IRQ_STATUS)
        assert irq & 1, f"{name}: IRQ_STATUS 0x{irq:x} after the restart"
        self.progress("%s: restarted at 0x%x with the group of sample %d", name, base, nxt)

    async def while_disabled(self):
        """The issued records publish while the ring is disabled, without an interrupt."""
        self.mem.backpressure("quarter")
        await ClockCycles(self.dut.core_clk, 600)
        published = await self.dumps.read_write_index()
        status = await self.axil.read(regs.STATUS)
        irq = await self.axil.read(regs.IRQ_STATUS)
        err = await self.axil.read(regs.ERR_STATUS)
        self.progress("disabled: write index %d, STATUS 0x%x, IRQ_STATUS 0x%x, ERR_STATUS 0x%x",
                      published, status, irq, err)
        assert published > self.dumps.read_index, "no issued record published while disabled"
        assert not status >> 8 & 1 and not irq & 1, \
            f"STATUS 0x{status:x}, IRQ_STATUS 0x{irq:x} while the dump ring is disabled"

    def seq_of(self, channel, boundary):
        dumps = [d for d in self.scoreboard.models[channel].dumps if d.boundary_count == boundary]
        if not dumps:
            self.scoreboard.advance(boundary + 1)
            dumps = [d for d in self.scoreboard.models[channel].dumps
                     if d.boundary_count == boundary]
        return dumps[0].seq


# Each case names the disable, the samples from the group boundary to the enable (None
# pipelines the enable behind the disable, 0 writes it next), and whether the ring gets a new
# base while it is disabled
@pyuvm.test(timeout_time=500, timeout_unit="us")
class DisableOneCycle(RingTest):
    """The dump ring disabled and enabled by back-to-back writes while a group of dumps waits
    behind a stalled write channel: the records in flight complete, the queued ones are dropped,
    counted and named in one RING_DISABLED event, and the ring restarts from index 0 with the
    next group."""

    case = ("one cycle", None, False)


@pyuvm.test(timeout_time=500, timeout_unit="us")
class DisableFewCycles(RingTest):
    """As DisableOneCycle, with the enable written after the disable has completed, fewer
    cycles later than the ring has queued records."""

    case = ("fewer cycles than queued records", 0, False)


@pyuvm.test(timeout_time=500, timeout_unit="us")
class DisableManyCycles(RingTest):
    """As DisableOneCycle, with the ring disabled over three dump groups, which are dropped and
    counted but not named in the event. The records in flight publish while the ring is
    disabled without an interrupt, and the ring restarts at the base written meanwhile."""

    case = ("many cycles", 3 * PERIOD + 60, True)


@pyuvm.test(timeout_time=500, timeout_unit="us")
class DisableKeepingReadIndex(RingTest):
    """As DisableOneCycle, with RING_READ_INDEX left at the count consumed before the disable.
    The enable clears the read index, so the restarted ring is empty and must write the next
    group from index 0."""

    case = ("one cycle, read index kept", None, False)
    rewrite_read_index = False


@pyuvm.test(timeout_time=300, timeout_unit="us")
class DisableEventsRing(RingTest):
    """The events ring disabled while rejected commands wait behind a stalled write channel:
    its records in flight publish, every other rejection is dropped and counted without a
    RING_DISABLED event, the dispatcher is not held, and the ring restarts from index 0."""

    async def body(self):
        await self.bring_up()
        ring = self.events
        kinds = set(range(1, 256))
        await ring.drain(quiet_polls=1)
        ring.enabled = False
        self.hold_write_ready()
        first = ring.read_index
        for _ in range(REJECTED):
            await self.axil.push_ok(commands.Command(BAD_OPCODE))
        await ClockCycles(self.dut.core_clk, 200)

        # Disable for a few hundred cycles, enable, and consume from index 0 again
        ctrl = ring.size_log2 << 1
        await self.axil.write_ok(regs.ring_reg(3, regs.RING_CTRL), ctrl)
        await ClockCycles(self.dut.core_clk, 300)
        status = await self.axil.wait_dispatcher_idle()
        await self.axil.write_ok(regs.ring_reg(3, regs.RING_CTRL), ctrl | 1)
        await self.axil.write_ok(regs.ring_reg(3, regs.RING_READ_INDEX), 0)
        self.mem.backpressure("quarter")
        await ClockCycles(self.dut.core_clk, 300)
        self.read_session_tail(ring, kinds)
        old = ring.records[first:]
        self.open_session(ring.base, ring)
        dropped = await self.axil.read(RING_DROP_COUNT + 4 * regs.RING_EVENT)
        numbers = [r.fields()["number"] for r in old if r.event_type == records.EV_CMD_REJECTED]
        self.progress("dispatcher idle with the ring disabled (CMD_STATUS 0x%08x), %d rejections "
                      "published, RING_DROP_COUNT %d", status, len(numbers), dropped)
        assert numbers == list(range(len(numbers))) and 0 < len(numbers) < REJECTED, \
            f"rejections published from the closing session: {numbers}"
        assert dropped == REJECTED - len(numbers), \
            f"RING_DROP_COUNT {dropped}, {REJECTED - len(numbers)} rejections not published"

        # The restarted ring takes the next rejections from index 0, and no event names the disable
        for _ in range(3):
            await self.axil.push_ok(commands.Command(BAD_OPCODE))
        await self.axil.wait_dispatcher_idle()
        await ring.drain(quiet_polls=2)
        fresh = [(r.ring_seq, r.fields()["number"]) for r in ring.records
                 if r.event_type == records.EV_CMD_REJECTED]
        assert fresh == [(k, REJECTED + k) for k in range(3)], f"after the restart: {fresh}"
        disabled = [r for r in self.saved + ring.records if r.event_type == EV_RING_DISABLED]
        assert not disabled, f"RING_DISABLED events for the events ring: {disabled}"
        rejects = await self.axil.read(regs.CMD_REJECT_COUNT)
        assert rejects == REJECTED + 3, f"CMD_REJECT_COUNT {rejects}"
