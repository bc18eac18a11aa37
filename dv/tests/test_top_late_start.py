# Top-level test of commands behind a late start

import pyuvm
from cocotb.triggers import ClockCycles

from env import regs
from azmodel import codes, commands, records
from env.env import AzTest

SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
FAST_RATE = int(0.4 * 2**32)

# Every context of slice 0, so that the starts reach the correlator at every slot phase
CHANNELS = tuple(range(13))
PAST_START = 1

# Core cycles that an aborted bit sync may take to report after the dispatcher is idle
ABORT_WAIT = 20_000
BITSYNC_ABORTED = 3
STATUS_ACTIVE = 1 << 0
STATUS_BITSYNC = 1 << 7


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class BitsyncBehindLateStart(AzTest):
    """Each of channels 0 to 12 gets a CHAN_START whose sample S already lies behind the count,
    so it ends with LATE_START, and a BITSYNC right behind it. The model starts no channel whose
    S is not ahead of the count, so it rejects that BITSYNC with CHANNEL_IDLE. Whenever the
    BITSYNC is taken instead, the late start must still end it with an aborted BITSYNC event, as
    a stop does. No channel may be left inactive with its bit sync running."""

    async def body(self):
        await self.bring_up()
        await self.wait_count(PAST_START + 256)
        first = (await self.axil.read(regs.CMD_STATUS)) >> 16
        numbers = {}
        for channel in CHANNELS:
            await self.command(commands.chan_code(channel, SHORT_CODE))
            await self.command(commands.chan_start(channel, 0, 0, FAST_RATE, 0, 0, PAST_START))
            await self.command(commands.bitsync(channel))
            base = first + 3 * CHANNELS.index(channel)
            numbers[channel] = (base + 1, base + 2)
        await self.axil.wait_dispatcher_idle()
        self.progress("channels %s started at sample %d with a BITSYNC behind each",
                      CHANNELS, PAST_START)

        # Give a taken bit sync time to report its abort
        await ClockCycles(self.dut.core_clk, ABORT_WAIT)
        await self.events.drain()
        events = self.events.records

        # Check every start, its bit sync and the channel's status
        wrong = []
        taken = 0
        for channel, (start, bitsync) in numbers.items():
            late = [r for r in events if r.event_type == records.EV_LATE_START
                    and r.channel == channel and r.fields()["number"] == start]
            if len(late) != 1:
                wrong.append(f"channel {channel}: {len(late)} LATE_START events for #{start}")
            rejects = [r.fields() for r in events if r.event_type == records.EV_CMD_REJECTED
                       and r.fields()["number"] == bitsync]
            ends = [r.fields() for r in events if r.event_type == records.EV_BITSYNC
                    and r.channel == channel]
            if rejects:
                if rejects[0]["cause"] != regs.CHANNEL_IDLE:
                    wrong.append(f"channel {channel}: BITSYNC #{bitsync} rejected with cause "
                                 f"{rejects[0]['cause']}")
            else:
                taken += 1
                if len(ends) != 1 or ends[0]["status"] != BITSYNC_ABORTED:
                    wrong.append(f"channel {channel}: BITSYNC #{bitsync} taken behind the late "
                                 f"start and never ended ({len(ends)} BITSYNC events "
                                 f"{[e['status'] for e in ends]})")
            status = await self.axil.read(regs.chan_status(channel))
            if status & (STATUS_ACTIVE | STATUS_BITSYNC):
                wrong.append(f"channel {channel}: CHAN_STATUS 0x{status:08x} after its late start")
        self.progress("%d of %d BITSYNC commands taken behind a late start", taken, len(CHANNELS))
        assert not wrong, "; ".join(wrong)


# A code that names secondary slot 1 without applying it, so that a search may run on it
SEARCH_SLOT = 1
SECONDARY = [0, 0, 1, 1, 0]
SEARCH_PERIODS = 4
NAMED = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4,
                      a_taps=codes.taps_from_exponents(4, [1]), a_init=0x9, sec_enable=False,
                      sec_slot=SEARCH_SLOT)
RUNNING_CHANNEL = 13
START_LEAD = 512


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class SearchBehindLateStart(AzTest):
    """Channels 0 to 12 each get a CHAN_START whose S already lies behind the count and a
    SECONDARY_SEARCH right behind it. The model rejects every such search with CHANNEL_IDLE, so
    no search runs, and a later search on channel 13, which runs, is taken. A search taken
    behind a late start must end with an aborted SECONDARY event, so that it never holds the
    single search engine."""

    async def body(self):
        await self.bring_up()
        await self.load_secondary(SEARCH_SLOT, SECONDARY)
        await self.wait_count(PAST_START + 256)
        first = (await self.axil.read(regs.CMD_STATUS)) >> 16
        for channel in CHANNELS:
            await self.command(commands.chan_code(channel, NAMED))
            await self.command(commands.chan_start(channel, 0, 0, FAST_RATE, 0, 0, PAST_START))
            await self.command(commands.secondary_search(channel, SEARCH_PERIODS))
        await self.axil.wait_dispatcher_idle()
        searches = {first + 3 * k + 2: channel for k, channel in enumerate(CHANNELS)}

        # Start a channel in time and search it
        now = await self.sample_count()
        await self.command(commands.chan_code(RUNNING_CHANNEL, NAMED))
        await self.command(commands.chan_start(RUNNING_CHANNEL, 0, 0, FAST_RATE, 0, 0,
                                               now + START_LEAD))
        status = await self.command(commands.secondary_search(RUNNING_CHANNEL, SEARCH_PERIODS))
        number = status >> 16
        await self.axil.wait_dispatcher_idle()
        await ClockCycles(self.dut.core_clk, ABORT_WAIT)
        await self.events.drain()
        events = self.events.records

        # Count the searches taken behind a late start and check that each one ended
        rejected = {r.fields()["number"]: r.fields()["cause"] for r in events
                    if r.event_type == records.EV_CMD_REJECTED}
        taken = [channel for n, channel in searches.items() if n not in rejected]
        ended = {r.channel for r in events if r.event_type == records.EV_SECONDARY}
        self.progress("searches taken behind a late start on channels %s, ended on %s", taken,
                      sorted(ended))
        wrong = [f"search on channel {c} taken behind its late start and never ended"
                 for c in taken if c not in ended]
        if number in rejected:
            wrong.append(f"SECONDARY_SEARCH #{number} of running channel {RUNNING_CHANNEL} "
                         f"rejected with cause {rejected[number]}")
        assert not wrong, "; ".join(wrong)


# Loop coefficient words of a CHAN_LOOP that must leave no trace, and the wait for the boundary at
# which a restarted channel's update applies (a 31-chip code takes about 78 samples a period)
LOOP_WORDS = (1, 2, 3, 4, 5, 6)
CHANNEL_EVENTS = (records.EV_DUMP_LOST, records.EV_DUMP_COPY_LOST, records.EV_LOCK,
                  records.EV_BITSYNC, records.EV_SECONDARY)
UPDATE_WAIT = 400
STATUS_TAG_SHIFT = 8


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class UpdateBehindLateStart(AzTest):
    """Each of channels 0 to 12 gets a late CHAN_START and a CHAN_UPDATE right behind it, and a
    CHAN_LOOP too where the build has the loop engine. The model rejects both with CHANNEL_IDLE.
    One that is taken instead must have no effect: it raises no event of its own, the channel
    stays stopped, and channel 0, started again in time, counts its update tags from 0."""

    async def body(self):
        await self.bring_up()
        await self.wait_count(PAST_START + 256)
        number = (await self.axil.read(regs.CMD_STATUS)) >> 16
        behind = {}
        for channel in CHANNELS:
            await self.command(commands.chan_code(channel, SHORT_CODE))
            await self.command(commands.chan_start(channel, 0, 0, FAST_RATE, 0, 0, PAST_START))
            await self.command(commands.chan_update(channel, dump_periods=2))
            behind[number + 2] = channel
            number += 3
            if self.has_loop:
                await self.command(commands.chan_loop(channel, LOOP_WORDS))
                behind[number] = channel
                number += 1
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()

        # Check the rejections and that every late channel stays stopped
        events = self.events.records
        rejected = {r.fields()["number"]: r.fields()["cause"] for r in events
                    if r.event_type == records.EV_CMD_REJECTED}
        wrong = [f"command #{n} of channel {c} rejected with cause {rejected[n]}"
                 for n, c in behind.items()
                 if rejected.get(n, regs.CHANNEL_IDLE) != regs.CHANNEL_IDLE]
        others = [r for r in events if r.event_type in CHANNEL_EVENTS]
        if others:
            wrong.append(f"channel events behind the late starts: {others}")
        for channel in CHANNELS:
            status = await self.axil.read(regs.chan_status(channel))
            if status & STATUS_ACTIVE:
                wrong.append(f"channel {channel}: CHAN_STATUS 0x{status:08x} after its late start")
        taken = [n for n in behind if n not in rejected]
        self.progress("%d of %d updates and loop settings taken behind a late start", len(taken),
                      len(behind))

        # Start channel 0 in time and update it once
        now = await self.sample_count()
        await self.command(commands.chan_start(0, 0, 0, FAST_RATE, 0, 0, now + START_LEAD))
        await self.wait_count(now + START_LEAD + 64)
        await self.command(commands.chan_update(0, dump_periods=1))
        await self.wait_samples(UPDATE_WAIT)
        status = await self.axil.read(regs.chan_status(0))
        tag = status >> STATUS_TAG_SHIFT & 0xFF
        self.progress("channel 0 started again: CHAN_STATUS 0x%08x, update tag %d", status, tag)
        if not status & STATUS_ACTIVE or tag != 1:
            wrong.append(f"channel 0 after its restart and one update: CHAN_STATUS 0x{status:08x}")
        assert not wrong, "; ".join(wrong)


# Epochs every 4 samples fill a two-record events ring, its queue and the buffers in front of it
EPOCH_PERIOD = 4
EPOCH_LEAD = 64
FILL_CYCLES = 3000
HELD_CYCLES = 2000
LATE_CHANNELS = tuple(range(5))


@pyuvm.test(timeout_time=3000, timeout_unit="us")
class LateStartsWithEventsHeld(AzTest):
    """The events ring is left full while epochs keep raising events, so that the events queue
    and every buffer in front of it fill. Channels 0 to 4 then get a CHAN_START whose S already
    lies behind the count. A LATE_START names a command and is not among the events that cannot
    wait (sample discontinuities, dump losses, lock changes, epochs and time marks), so once
    firmware drains the ring every one of the five must arrive."""

    rings_log2 = (10, 8, 4, 1)

    async def body(self):
        await self.bring_up()
        await self.events.drain()
        self.events.consume = False

        # Hold the events path full with epochs
        now = await self.sample_count()
        await self.command(commands.epoch(EPOCH_PERIOD, now + EPOCH_LEAD))
        await ClockCycles(self.dut.core_clk, FILL_CYCLES)
        written = await self.events.read_write_index()
        assert written == self.events.read_index + 2, \
            f"events ring holds {written - self.events.read_index} records, expected it full"

        # Start each channel late, then stop the epochs
        first = (await self.axil.read(regs.CMD_STATUS)) >> 16
        for channel in LATE_CHANNELS:
            await self.command(commands.chan_code(channel, SHORT_CODE))
            await self.command(commands.chan_start(channel, 0, 0, FAST_RATE, 0, 0, PAST_START))
        await self.command(commands.epoch(0, 0))
        await self.axil.wait_dispatcher_idle()
        await ClockCycles(self.dut.core_clk, HELD_CYCLES)
        starts = [first + 2 * k + 1 for k in range(len(LATE_CHANNELS))]
        err = await self.axil.read(regs.ERR_STATUS)
        lost = await self.axil.read(regs.EVENTS_LOST_COUNT)
        self.progress("late starts %s pushed with the events path held: ERR_STATUS 0x%x, "
                      "EVENTS_LOST_COUNT %d", starts, err, lost)

        # Drain the ring and look for every late start
        self.events.consume = True
        await self.events.drain()
        late = {r.fields()["number"]: r.channel for r in self.events.records
                if r.event_type == records.EV_LATE_START}
        missing = [n for n in starts if n not in late]
        self.progress("LATE_START events delivered for commands %s", sorted(late))
        assert err >> regs.ERR_LATE_START & 1, f"ERR_STATUS 0x{err:x} misses the late start"
        assert not missing, f"no LATE_START event for commands {missing} (EVENTS_LOST_COUNT " \
            f"{lost} with the events path held)"
