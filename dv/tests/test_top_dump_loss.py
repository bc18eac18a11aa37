# Top-level test of dump losses and their events

import pyuvm
from cocotb.triggers import ClockCycles

from env import regs
from env.env import AzTest
from azmodel import codes, commands, records
from azmodel.block import Block

CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
CODE_RATE = 1 << 30
PERIOD = 124
START_LEAD = 512

# Every context of slice 0, with boundaries 4 samples apart in one group every 124 samples, so
# that the rings go quiet between groups. Neighbours run different generations
CHANNELS = tuple(range(13))
START_CHIPS = tuple(range(1, 14))
GENERATIONS = tuple(1 + channel % 2 for channel in CHANNELS)

ALL_ERRORS = 0x7FFF
DUMP_LOST_BIT = 1 << regs.ERR_DUMP_LOST
COPY_LOST_BIT = 1 << regs.ERR_DUMP_COPY_LOST
ERROR_IRQ = 1 << regs.IRQ_ERROR
RING_FULL_BIT = 8 + regs.RING_DUMP
SLICE, COPY = 0, 1

# Samples that a loss event may trail the boundary of the dump that raised it, as the
# specification bounds it (Event record)
EVENT_LAG = 9

# The second stall loses dumps from 5,300 samples (68,900 core cycles) after the first loss on,
# past the span of a 16-bit cycle timer, so that an event rearmed by time rather than by the
# status bit would show
REARM_SPAN = 5300
STALL_LEAD = 500
SHORT_LOSS = 200
FLUSH = 100
ERR_WAIT = 3000


@pyuvm.test(timeout_time=1000, timeout_unit="us")
class DumpLossEvents(AzTest):
    """Thirteen channels in slice 0 close a dump every 124 samples. Write-ready held low makes
    the dump ring hold the collector, so that the slice dump FIFO overflows, and a dump ring of
    64 records left unread drops copies. One DUMP_LOST must follow each setting of ERR_STATUS[4]
    and one DUMP_COPY_LOST each setting of ERR_STATUS[5], naming the channel and generation of
    the model's event. None may follow a loss while the bit stays set: three fills of the ring
    with ERR_STATUS[5] cleared once between the second and the third, and a second stall more than
    5,300 samples after the first loss. Firmware then clears both bits, and the next stall must
    raise DUMP_LOST again. IRQ_STATUS[4] and irq_o follow ERR_STATUS, a W1C of IRQ_STATUS[4] leaves
    them set, CHAN_LOSS counts every missing dump in its own half and clears when read, each fill
    raises one RING_FULL, and every dump that arrives is bit-exact, with the lost flag on each
    dump behind a slice loss."""

    rings_log2 = (6, 8, 4, 8)

    def connect_phase(self):
        super().connect_phase()
        self.findings = []
        self.clears = []
        self.windows = []
        self.losses_read = {channel: [0, 0] for channel in CHANNELS}
        self.window_losses = {channel: [0, 0] for channel in CHANNELS}

    def expect(self, condition, message):
        if not condition:
            self.findings.append(message)
            self.logger.error(message)

    # Channels and registers

    async def start_channels(self):
        """Start each channel as often as its generation says, stopping every run but the last
        before its start sample."""
        for channel, generation in zip(CHANNELS, GENERATIONS):
            await self.command(commands.chan_code(channel, CODE))
            for _ in range(generation - 1):
                now = await self.sample_count()
                await self.start_coded(channel, CODE, now + 4 * START_LEAD, code_rate=CODE_RATE)
                await self.command(commands.chan_stop(channel))
                self.scoreboard.stop(channel, now)
        await self.axil.wait_dispatcher_idle()
        start = await self.sample_count() + START_LEAD
        for channel, chip in zip(CHANNELS, START_CHIPS):
            await self.start_coded(channel, CODE, start, code_rate=CODE_RATE, chip=chip)
        await self.axil.wait_dispatcher_idle()
        for channel, generation in zip(CHANNELS, GENERATIONS):
            status = await self.axil.read(regs.chan_status(channel))
            assert status & 1 and status >> 1 & 0xF == generation, \
                f"channel {channel}: CHAN_STATUS 0x{status:08x}, generation {generation} expected"
        self.progress("channels 0 to 12 run generations %s from sample %d", GENERATIONS, start)
        return start

    async def check_error_state(self, want_err, when):
        """ERR_STATUS, IRQ_STATUS[4] and irq_o as the specification gives them for want_err."""
        err = await self.axil.read(regs.ERR_STATUS)
        irq = await self.axil.read(regs.IRQ_STATUS)
        await ClockCycles(self.dut.core_clk, 2)
        pin = int(self.dut.irq.value)
        want_irq = int(want_err != 0)
        self.expect(err == want_err, f"{when}: ERR_STATUS 0x{err:x}, expected 0x{want_err:x}")
        self.expect(irq >> regs.IRQ_ERROR & 1 == want_irq and pin == want_irq,
                    f"{when}: IRQ_STATUS 0x{irq:x} and irq_o {pin} with ERR_STATUS 0x{err:x}")
        self.progress("%s: ERR_STATUS 0x%x, IRQ_STATUS[4] %d, irq_o %d", when, err,
                      irq >> regs.IRQ_ERROR & 1, pin)

    async def clear_errors(self, mask, want_err, when):
        self.clears.append((await self.sample_count(), mask))
        await self.axil.write_ok(regs.ERR_STATUS, mask)
        await self.check_error_state(want_err, when)

    async def wait_error(self, bit):
        """Poll ERR_STATUS until bit is set and return the sample count that saw it."""
        first = await self.sample_count()
        while True:
            err = await self.axil.read(regs.ERR_STATUS)
            now = await self.sample_count()
            if err >> bit & 1:
                return now
            assert now - first < ERR_WAIT, \
                f"ERR_STATUS 0x{err:x} without bit {bit} after {now - first} samples"
            await self.wait_samples(32)

    async def read_losses(self, when=None):
        """Read every channel's CHAN_LOSS, which clears on reading, and add it up."""
        seen = {}
        for channel in CHANNELS:
            value = await self.axil.read(regs.chan_loss(channel))
            seen[channel] = (value & 0xFFFF, value >> 16)
            for kind in (SLICE, COPY):
                self.losses_read[channel][kind] += seen[channel][kind]
                self.window_losses[channel][kind] += seen[channel][kind]
        if when is not None:
            self.progress("%s: CHAN_LOSS (dumps, copies) %s", when, seen)
        return seen

    async def lose_until_counted(self, kind):
        """Wait until CHAN_LOSS counts a loss of kind and return the sample count that saw it."""
        first = await self.sample_count()
        while True:
            seen = await self.read_losses()
            now = await self.sample_count()
            if any(counts[kind] for counts in seen.values()):
                return now
            assert now - first < ERR_WAIT, \
                f"no loss counted in CHAN_LOSS after {now - first} samples"
            await self.wait_samples(32)

    async def open_window(self):
        self.window_losses = {channel: [0, 0] for channel in CHANNELS}
        return await self.sample_count()

    async def close_window(self, kind, begin, when):
        """Record the samples in which losses of kind may fall, and check that CHAN_LOSS
        counted losses of that kind alone in them."""
        self.windows.append((kind, begin, await self.sample_count()))
        await self.read_losses()
        totals = [sum(counts[k] for counts in self.window_losses.values()) for k in (SLICE, COPY)]
        self.progress("%s: CHAN_LOSS counted %d dumps and %d copies over samples %d to %d", when,
                      *totals, begin, self.windows[-1][2])
        other = [channel for channel, counts in self.window_losses.items() if counts[1 - kind]]
        self.expect(not other,
                    f"{when}: CHAN_LOSS counts the other kind of loss on channels {other}")
        self.expect(any(counts[kind] for counts in self.window_losses.values()),
                    f"{when}: CHAN_LOSS counts no loss")

    # Losses

    def hold_write_ready(self):
        channel = self.mem.ram.write_if.w_channel
        channel.clear_pause_generator()
        channel.pause = True

    async def stall(self, wait_bit, when, until=0):
        """Hold write-ready until dumps are lost in the slice, then let the rings flush. With
        wait_bit the first loss must set ERR_STATUS[4], and its sample count is returned."""
        begin = await self.open_window()
        self.hold_write_ready()
        if wait_bit:
            lost = await self.wait_error(regs.ERR_DUMP_LOST)
            self.progress("%s: ERR_STATUS[4] set by sample %d", when, lost)
        else:
            lost = await self.lose_until_counted(SLICE)
            self.progress("%s: a slice loss counted by sample %d", when, lost)
        await self.wait_count(max(lost + SHORT_LOSS, until))
        self.mem.backpressure("none")
        await self.wait_samples(FLUSH)
        await self.close_window(SLICE, begin, when)
        return lost

    async def fill(self, wait_bit, want_err, when):
        """Stop reading the dump ring until it is full and copies are dropped, then drain it."""
        begin = await self.open_window()
        self.dumps.consume = False
        while not await self.axil.read(regs.STATUS) >> RING_FULL_BIT & 1:
            now = await self.sample_count()
            assert now - begin < ERR_WAIT, \
                f"dump ring not full {now - begin} samples after the stop"
            await self.wait_samples(16)
        full = await self.sample_count()
        if wait_bit:
            await self.wait_error(regs.ERR_DUMP_COPY_LOST)
        else:
            await self.lose_until_counted(COPY)
        await self.wait_samples(SHORT_LOSS)
        self.progress("%s: dump ring full by sample %d, read again from sample %d", when, full,
                      await self.sample_count())
        await self.check_error_state(want_err, when)
        self.dumps.consume = True
        await self.dumps.poll_once()
        await self.wait_samples(FLUSH)
        status = await self.axil.read(regs.STATUS)
        self.expect(not status >> RING_FULL_BIT & 1, f"{when}: STATUS 0x{status:x} after draining")
        await self.close_window(COPY, begin, when)

    # Accounting

    async def missing_dumps(self):
        """Let the last dumps arrive and return the (boundary, channel, gen, seq) of every dump
        that closed and never reached the ring."""
        await self.wait_samples(FLUSH)
        upto = await self.sample_count() - PERIOD
        await self.dumps.drain(quiet_polls=1)
        self.scoreboard.advance(upto)
        missing = []
        for channel in CHANNELS:
            model = self.scoreboard.models[channel]
            seen = {r.seq for r in self.scoreboard.dumps[(channel, model.gen)]}
            missing += [(d.boundary_count, channel, d.gen, d.seq) for d in model.dumps
                        if d.boundary_count < upto and d.seq not in seen]
        return sorted(missing), upto

    def classify(self, missing):
        """Split the missing dumps by the window that their boundary falls in."""
        losses = {SLICE: [], COPY: []}
        for loss in missing:
            kinds = [kind for kind, begin, end in self.windows if begin <= loss[0] < end]
            self.expect(len(kinds) == 1, f"channel {loss[1]} dump {loss[3]} (boundary {loss[0]}) "
                                         "missing outside any stall or fill")
            if kinds:
                losses[kinds[0]].append(loss)
        return losses

    def replay(self, losses):
        """Run the losses and firmware's clears through the block model in sample order."""
        block = Block()
        steps = [(loss[0], 1 + kind, loss[1:3]) for kind in (SLICE, COPY) for loss in losses[kind]]
        steps += [(count, 0, mask) for count, mask in self.clears]
        for count, step, what in sorted(steps):
            if step == 0:
                block.write_err_status(what)
            elif step == 1 + SLICE:
                block.report_dump_lost(*what, count)
            else:
                block.report_copy_lost(*what, count)
        return block

    def compare_events(self, block, kind):
        """Match every seen loss event of kind to one of the model's with the same channel and
        generation and a sample count at most EVENT_LAG after the model's."""
        name = records.EVENT_NAMES[kind]
        want = block.event_records({kind})
        seen = [r for r in self.events.records if r.event_type == kind]
        self.progress("%s events seen (channel, generation, sample) %s", name,
                      [(r.channel, r.word1, r.sample_count) for r in seen])
        self.progress("%s events of the model %s", name,
                      [(e.channel, e.word1, e.sample_count) for e in want])
        unmatched = list(want)
        for got in seen:
            match = [e for e in unmatched if (e.channel, e.word1) == (got.channel, got.word1)
                     and 0 <= got.sample_count - e.sample_count <= EVENT_LAG]
            if match:
                unmatched.remove(match[0])
            else:
                self.expect(False, f"{name} of channel {got.channel} (word 1 0x{got.word1:x}) at "
                                   f"sample {got.sample_count}, which the model does not raise")
        for event in unmatched:
            self.expect(False, f"no {name} for the loss of channel {event.channel} generation "
                               f"{event.word1} at boundary {event.sample_count}, which the model "
                               "raises")

    async def compare_losses(self, block):
        await self.read_losses("at the end")
        again = await self.read_losses("read again")
        self.expect(not any(a or b for a, b in again.values()), f"CHAN_LOSS kept {again}")
        for channel in CHANNELS:
            value = block.read_chan_loss(channel)
            want = (value & 0xFFFF, value >> 16)
            got = tuple(self.losses_read[channel])
            self.expect(got == want, f"channel {channel}: CHAN_LOSS added up to (dumps, copies) "
                                     f"{got}, the model counts {want}")

    async def compare_dumps(self, losses):
        """The dumps that arrived are bit-exact, and a dump right behind a slice loss is flagged."""
        board = self.scoreboard
        lost = {(loss[1], loss[3]) for kind in (SLICE, COPY) for loss in losses[kind]}
        in_slice = {(loss[1], loss[3]) for loss in losses[SLICE]}
        board.excused |= lost
        for channel in CHANNELS:
            for dump in board.models[channel].dumps:
                dump.lost_before = dump.seq > 0 and (channel, dump.seq - 1) in in_slice
        await self.check_dumps(margin_samples=PERIOD)

    async def body(self):
        await self.bring_up()
        self.dumps.allow_seq_gaps = True
        self.events.poll_cycles = 512
        for ring in (self.rings[regs.RING_MEAS], self.rings[regs.RING_ACQ]):
            ring.enabled = False
        await self.axil.write_ok(regs.IRQ_ENABLE, ERROR_IRQ)
        start = await self.start_channels()

        # Bring-up counts invalid samples before the player starts, so clear its gap bit
        await self.clear_errors(ALL_ERRORS, 0, "before any loss")
        await self.wait_count(start + 2 * PERIOD)

        # Lose dumps in the slice, and check that IRQ_STATUS[4] is cleared only in ERR_STATUS
        first = await self.stall(True, "first stall")
        await self.axil.write_ok(regs.IRQ_STATUS, ERROR_IRQ)
        await self.check_error_state(DUMP_LOST_BIT, "after a W1C of IRQ_STATUS[4]")

        # Drop copies three times, clearing ERR_STATUS[5] alone before the third
        both = DUMP_LOST_BIT | COPY_LOST_BIT
        await self.fill(True, both, "first fill")
        await self.fill(False, both, "second fill")
        await self.clear_errors(COPY_LOST_BIT, DUMP_LOST_BIT, "ERR_STATUS[5] cleared")
        await self.fill(True, both, "third fill")

        # Lose dumps again with ERR_STATUS[4] still set, long after the first loss
        await self.wait_count(first + REARM_SPAN - STALL_LEAD)
        await self.stall(False, "second stall", until=first + REARM_SPAN)

        # Clear both bits, then lose dumps once more
        await self.clear_errors(both, 0, "both bits cleared")
        await self.stall(True, "third stall")
        await self.check_error_state(DUMP_LOST_BIT, "after the third stall")

        # Account for every missing dump against the model
        missing, upto = await self.missing_dumps()
        losses = self.classify(missing)
        self.progress("before sample %d: %d dumps lost in the slice, %d copies dropped", upto,
                      len(losses[SLICE]), len(losses[COPY]))
        self.expect(losses[SLICE] and losses[COPY], "a kind of loss never happened")
        await self.events.drain(quiet_polls=1)
        block = self.replay(losses)
        for kind in (records.EV_DUMP_LOST, records.EV_DUMP_COPY_LOST):
            self.compare_events(block, kind)
        await self.compare_losses(block)
        fulls = [r.fields()["ring"] for r in self.events.records
                 if r.event_type == records.EV_RING_FULL]
        self.expect(fulls == [regs.RING_DUMP] * 3,
                    f"RING_FULL events of rings {fulls}, one of the dump ring per fill expected")
        await self.compare_dumps(losses)
        assert not self.findings, f"{len(self.findings)} findings: " + "; ".join(self.findings)
