# Top-level run with every unit active at once

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from env import regs
from azmodel import bsync, codes, commands, frontend, loop, records
from azmodel.block import Block
from test_top_codes import (CODE_BASE, DONE, INPUT_PER_MS, PRIME, TAKEN, WEIL_LENGTH, CodesTest,
                            rate)

# Halving the channel count shortens the run by only about a tenth, because the simulator steps
# every context whether it runs or not, so the run keeps all 104
CHANNELS = 104
CHIP_RATE = rate(0.25)
PERIOD_1023 = 4092
PERIOD_127 = 508
TABLE_SLOT = 4
MEMORY_SLOT = 9
BIG_LOAD_CHIPS = 20_000
BIG_LOAD_SLOTS = (10, 16)
EPOCH_PERIOD = 4096
PPS_PERIOD = 8192
ACQ_CODE = codes.gps_ca(5)
ACQ_BINS = (1250, 500, 2)
FAULT_BINS = (1250, 500, 1)
FAULT_BITSYNC_SUMS = (6, 16)
FIRST_ACCEPT_EDGE = 5
ALL_IRQ = 0x7F
BITSYNC_SETTINGS = dict(tint_ms=1, periods_per_bit=4, margin=0.5)
TAPS7 = codes.taps_from_exponents(7, [3])
TAPS5 = codes.taps_from_exponents(5, [3])
QUIET_EVENTS = (records.EV_CMD_REJECTED, records.EV_LATE_START, records.EV_DUMP_LOST,
                records.EV_DUMP_COPY_LOST, records.EV_RING_FULL, records.EV_RING_ERROR,
                records.EV_SECONDARY)
LOOP_OPCODES = (commands.OP_CHAN_CODE, commands.OP_CHAN_START, commands.OP_CHAN_LOOP,
                commands.OP_CHAN_UPDATE)


def channel_kind(channel):
    if channel % 26 == 6:
        return "weil"
    if channel % 26 == 19:
        return "memory"
    if channel % 13 == 3:
        return "loop"
    if channel % 26 == 11:
        return "bitsync"
    return "lfsr"


def weil_code(channel):
    return codes.weil(PRIME, 100 + 37 * channel, 9213 - 32 * (channel % 7), table_slot=TABLE_SLOT)


def bitsync_code(channel):
    return codes.lfsr(7, TAPS7, 1 + channel % 127)


class FullTest(CodesTest):
    """Shared steps of the full run: channel plan, loop and invariant checks, events, rings."""

    # The dump ring ends where its write-index copy sits, 0x8000 bytes from the base
    rings_log2 = (9, 8, 4, 8)

    def connect_phase(self):
        super().connect_phase()
        self.loop_channels = {}
        self.bitsync_jobs = []
        self.epoch_first = None
        self.pushed = []
        self.loop_model = None

    async def push_numbered(self, command):
        self.pushed.append(command)
        return await super().push_numbered(command)

    # Channel plan

    async def start_plan(self, start, channels, memory_chips):
        band1 = 1 if self.num_bands > 1 else 0
        firsts = {}
        for channel in channels:
            kind = channel_kind(channel)
            band = channel % 2 * band1
            carrier = rate(0.0007 * (channel % 17) - 0.005)
            if kind == "weil":
                code = weil_code(channel)
                firsts[channel] = await self.start_code(channel, code, start, band=band,
                                                        chip=WEIL_LENGTH - 700, code_rate=CHIP_RATE,
                                                        carrier_rate=carrier, spacing=7)
            elif kind == "memory":
                firsts[channel] = await self.start_code(channel, codes.mem(MEMORY_SLOT, memory_chips),
                                                        start, band=band, chip=37 * channel % memory_chips,
                                                        code_rate=CHIP_RATE, carrier_rate=carrier,
                                                        spacing=channel % 16)
            elif kind == "loop":
                code = codes.gps_ca(channel % 32 + 1)
                await self.start_code(channel, code, start, band=band, code_rate=CHIP_RATE,
                                      carrier_rate=carrier, spacing=7, loop_enable=True)
                self.loop_channels[channel] = code.length
            elif kind == "bitsync":
                firsts[channel] = await self.start_code(channel, bitsync_code(channel), start,
                                                        band=band, code_rate=CHIP_RATE,
                                                        carrier_rate=carrier, spacing=15)
            else:
                sec = 1 if channel % 10 == 0 else None
                code = codes.gps_ca(channel % 32 + 1, sec_slot=sec)
                firsts[channel] = await self.start_code(channel, code, start, band=band,
                                                        chip=(channel * 97) % 1023,
                                                        code_rate=CHIP_RATE, carrier_rate=carrier,
                                                        spacing=channel % 16,
                                                        sec_index=channel % 7 if sec else 0)
        for channel in self.loop_channels:
            if channel in channels:
                words = loop.loop_coefficients(15.0, 1.0, 0.1, spacing=7)
                self.numbers.append(await self.push_numbered(commands.chan_loop(
                    channel, words, enable=True, cn0_window=10, phase_lock=0x80, code_lock=48)))
                self.numbers.append(await self.push_numbered(commands.chan_update(channel,
                                                                                  loop=True)))
        await self.expect_taken()
        return firsts

    async def push_bitsyncs(self, channels, min_sums, max_sums, start):
        """BITSYNC right after a common boundary, so that the first summed dump is known."""
        now = await self.sample_count()
        boundary = start + -(-(now + 32 - start) // PERIOD_127) * PERIOD_127
        await self.wait_count(boundary + 16)
        for channel in channels:
            self.numbers.append(await self.push_numbered(commands.bitsync(
                channel, min_sums=min_sums, max_sums=max_sums, **BITSYNC_SETTINGS)))
        await self.expect_taken()
        executed = await self.sample_count()
        assert executed + 16 < boundary + PERIOD_127, \
            f"BITSYNC reached sample {executed}, too near the boundary {boundary + PERIOD_127}"
        for channel in channels:
            self.bitsync_jobs.append(dict(channel=channel, executed=executed, min_sums=min_sums,
                                          max_sums=max_sums))
        self.progress("BITSYNC on channels %s after sample %d", channels, executed)

    def expected_bitsync(self, job):
        """The model's decision from the model's own prompt sums, or None while it runs."""
        model = self.scoreboard.models[job["channel"]]
        dumps = [d for d in model.dumps if d.start_count > job["executed"]]
        prompts = [int(d.sums[2][0]) for d in dumps]
        result = bsync.bitsync(prompts, BITSYNC_SETTINGS["tint_ms"],
                               BITSYNC_SETTINGS["periods_per_bit"], BITSYNC_SETTINGS["margin"],
                               job["min_sums"], job["max_sums"])
        if result.status != bsync.DECIDED and len(prompts) < job["max_sums"]:
            return None
        return records.bitsync_event(job["channel"], result.status, result.edge, dumps[0].seq,
                                     result.bits)

    def check_bitsync_events(self, drained):
        """Every BITSYNC event of a channel, in order, against the model's result of each of the
        channel's jobs in the order they were pushed, and no event on any other channel. The
        model runs up to sample drained, by which the events ring was read, so that it holds
        every dump that a delivered event can have used."""
        self.scoreboard.advance(drained)
        done = 0
        events = [r for r in self.events.records if r.event_type == records.EV_BITSYNC]
        channels = sorted({job["channel"] for job in self.bitsync_jobs})
        stray = [r.channel for r in events if r.channel not in channels]
        assert not stray, f"BITSYNC events of channels {stray} that ran no bit sync"
        for channel in channels:
            jobs = [job for job in self.bitsync_jobs if job["channel"] == channel]
            wants = [self.expected_bitsync(job) for job in jobs]
            got = [r for r in events if r.channel == channel]
            assert len(got) <= len(jobs), \
                f"channel {channel}: {len(got)} BITSYNC events for {len(jobs)} jobs"
            for k, (record, want) in enumerate(zip(got, wants)):
                seen = record.fields()
                assert want is not None, \
                    f"channel {channel} BITSYNC {k} {seen['status']} arrived by sample {drained}, " \
                    "while the model's job still runs"
                expected = want.fields()
                keys = ("status", "first_seq") if expected["status"] != bsync.DECIDED else \
                    ("status", "edge", "first_seq", "signs")
                wrong = {key: (seen[key], expected[key]) for key in keys
                         if seen[key] != expected[key]}
                assert not wrong, f"channel {channel} BITSYNC {k} (seen, model): {wrong}"
                self.progress("channel %d BITSYNC %d as the model: %s", channel, k,
                              {key: seen[key] for key in keys if key != "signs"})
                done += 1
            for k in range(len(got), len(jobs)):
                assert wants[k] is None, \
                    f"no BITSYNC event {k} of channel {channel}, model {wants[k].fields()}"
        return done

    # Invariants of loop channels, whose rates the loop engine writes

    def check_loop_invariants(self, gen=1):
        """Dumps in order, none lost or repeated, and every boundary where the code NCO puts it."""
        checked = 0
        for channel, length in self.loop_channels.items():
            dumps = [r for r in self.dumps.records if r.channel == channel and r.gen == gen]
            assert len(dumps) >= 3, f"loop channel {channel}: {len(dumps)} dumps"
            seqs = [d.seq for d in dumps]
            assert seqs == list(range(len(seqs))), f"loop channel {channel}: sequence {seqs[:12]}"
            bounds = [d.boundary_count for d in dumps]
            assert all(b > a for a, b in zip(bounds, bounds[1:])), \
                f"loop channel {channel}: boundaries out of order"
            assert all(d.periods == 1 and not d.short for d in dumps), \
                f"loop channel {channel}: a dump is short or not one period"
            assert dumps[-1].tag == 1, f"loop channel {channel}: tag {dumps[-1].tag} after the bind"
            for m in (r for r in self.rings[regs.RING_MEAS].records if r.channel == channel):
                if m.chip == 0 and m.fraction < m.code_rate:
                    continue
                count = self.epoch_first + m.epoch_number * EPOCH_PERIOD
                boundary = count + -(-(((length - m.chip) << 32) - m.fraction) // m.code_rate)
                if boundary < bounds[-1]:
                    assert boundary in bounds, \
                        f"loop channel {channel}: epoch at {count} (chip {m.chip}, rate " \
                        f"0x{m.code_rate:x}) puts a boundary at {boundary}, dumps close at " \
                        f"{[b for b in bounds if abs(b - boundary) < 8192]}"
                    checked += 1
        return checked

    # Loop channels against the block model, which closes their loops on its own dumps

    def start_loop_model(self, at):
        """Replay the epoch and the loop channels' commands into a block model from sample at.
        Every one of them must have been executed by then and before the channels start."""
        model = Block(num_bands=self.num_bands, has_weil=bool(self.has_weil))
        model.count = at
        for command in self.pushed:
            if command.opcode == commands.OP_EPOCH or (
                    command.opcode in LOOP_OPCODES
                    and commands.fields(command)["ch"] in self.loop_channels):
                model.command(at, command)
        self.loop_model = model
        self.progress("loop channels %s replayed into the block model from sample %d",
                      sorted(self.loop_channels), at)

    def run_loop_model(self, upto):
        model = self.loop_model
        if upto <= model.count:
            return
        bands = [self.harness.samples(model.count, upto - model.count, band)
                 for band in range(self.num_bands)]
        bands += [(None, None)] * (3 - self.num_bands)
        model.run(*bands[0], *bands[1], i2=bands[2][0], q2=bands[2][1])

    def compare_loop_channels(self, upto, now, lossy=False):
        """Every dump, measurement and LOCK event of the loop channels equals the model's. Those
        that close before upto must have arrived, but for excused dump copies and, on lossy
        rings, measurements that other checks account for."""
        self.run_loop_model(now)
        model = self.loop_model
        wrong = []
        totals = [0, 0, 0]
        steered = 0
        for channel in sorted(self.loop_channels):
            gen = model.gen[channel]
            writes = [n for n, applying in model.channels[channel].applied
                      if any(p.source == "loop" for p in applying)]
            seen = {r.seq: r for r in self.dumps.records if r.channel == channel and r.gen == gen}
            want = {d.seq: d for d in model.dumps[channel]}
            for seq, dump in want.items():
                if seq in seen:
                    expected = records.DumpRecord.from_dump(dump)
                    if expected.key() != seen[seq].key():
                        wrong.append(self.dump_difference(channel, expected, seen[seq]))
                    totals[0] += 1
                    steered += bool(writes) and dump.start_count >= writes[0]
                elif dump.boundary_count < upto and (channel, seq) not in self.scoreboard.excused:
                    wrong.append(f"channel {channel}: dump {seq} (boundary {dump.boundary_count}) "
                                 "never arrived")
            extra = sorted(set(seen) - set(want))
            if extra:
                wrong.append(f"channel {channel}: dumps {extra[:4]} that the model has not closed")

            # Measurements by epoch number
            meas = {m.epoch_number: m for m in self.rings[regs.RING_MEAS].records
                    if m.channel == channel and m.gen == gen}
            for m in model.measurements[channel]:
                got = meas.get(m.epoch_number)
                if got is None:
                    if m.count < upto and not lossy:
                        wrong.append(f"channel {channel}: no measurement of epoch {m.count}")
                    continue
                expected = records.MeasRecord.from_measurement(m)
                if expected.key() != got.key():
                    wrong.append(f"channel {channel} epoch {m.count}: seen {got.key()}, model "
                                 f"{expected.key()}")
                totals[1] += 1

            # LOCK events in order, the last ones of the model possibly still in flight
            locks = [e.key() for e in self.events_of(records.EV_LOCK) if e.channel == channel]
            model_locks = [e.key() for e in model.events
                           if e.event_type == records.EV_LOCK and e.channel == channel]
            if lossy:
                rest = iter(model_locks)
                matched = all(key in rest for key in locks)
                late = []
            else:
                matched = locks == model_locks[:len(locks)]
                late = [key for key in model_locks[len(locks):] if key[3] < upto]
            if not matched or late:
                wrong.append(f"channel {channel}: LOCK events (type, channel, word1, count) "
                             f"{locks[:4]}, model {model_locks[:4]}")
            totals[2] += len(locks)
        assert not wrong, f"{len(wrong)} loop-channel differences: " + "; ".join(wrong[:4])
        assert steered, "no compared loop-channel dump ran on a loop rate write"
        self.progress("loop channels: %d dumps (%d on loop rates), %d measurements and %d LOCK "
                      "events equal the model's closed loops", totals[0], steered, *totals[1:])
        return totals

    def dump_difference(self, channel, expected, seen):
        names = ("channel", "gen", "short", "long", "lost_before", "tag", "periods", "seq",
                 "boundary", "sums")
        fields = {n: (s, w) for n, s, w in zip(names, seen.key(), expected.key()) if s != w}
        rates = [(n, [(hex(p.carrier_rate or 0), hex(p.code_rate or 0)) for p in applying])
                 for n, applying in self.loop_model.channels[channel].applied
                 if n < expected.boundary_count][-2:]
        return f"channel {channel} dump {expected.seq}: (seen, model) {fields}, model rates " \
               f"applied at {rates}"

    def compare_measurements(self, channels, upto):
        board = self.scoreboard
        seen = {}
        for m in self.rings[regs.RING_MEAS].records:
            seen.setdefault((m.channel, m.gen), {})[m.epoch_number] = m
        count = 0
        for channel in channels:
            model = board.models[channel]
            got = seen.get((channel, model.gen), {})
            for want in model.measurements:
                if want.count >= upto:
                    continue
                want.epoch_number = board.epoch_numbers.get(want.count, -1) & 0xFFFF
                record = got.get(want.epoch_number)
                assert record is not None, f"channel {channel}: no measurement of epoch {want.count}"
                expected = records.MeasRecord.from_measurement(want, record.ring_seq)
                assert expected.key() == record.key(), \
                    f"channel {channel} epoch {want.count}: seen {record.key()}, model {expected.key()}"
                count += 1
        return count

    # Interrupt

    async def check_irq_follows(self, enable, wait_for):
        """Clear the enabled bit, see irq_o low, then high again once its cause recurs."""
        await self.axil.write_ok(regs.IRQ_ENABLE, enable)
        await self.axil.write_ok(regs.IRQ_STATUS, enable)
        await ClockCycles(self.dut.core_clk, 3)
        status = await self.axil.read(regs.IRQ_STATUS)
        assert int(self.dut.irq.value) == bool(status & enable), \
            f"irq_o {int(self.dut.irq.value)} with IRQ_STATUS 0x{status:x}, enable 0x{enable:x}"
        await wait_for()
        await ClockCycles(self.dut.core_clk, 4)
        status = await self.axil.read(regs.IRQ_STATUS)
        assert status & enable and int(self.dut.irq.value) == 1, \
            f"irq_o {int(self.dut.irq.value)} with IRQ_STATUS 0x{status:x} after the cause"

    # Events

    def events_of(self, *types):
        return [r for r in self.events.records if r.event_type in types]

    def check_acq_done(self, expected):
        """One ACQ_DONE per acquisition record in ring order, failed records included."""
        seen = [r.fields() for r in self.events_of(records.EV_ACQ_DONE)]
        want = [record.done_event().fields() for record in expected]
        for fields in seen + want:
            fields.pop("count")
        assert seen == want, f"ACQ_DONE events {seen}, model {want}"

    def check_quiet(self, allowed=()):
        noisy = [r for r in self.events.records if r.event_type in QUIET_EVENTS
                 and r.event_type not in allowed]
        assert not noisy, f"unexpected events: {[(r.name, r.channel, hex(r.word1)) for r in noisy[:6]]}"

    # Reset in flight

    async def big_load(self, slot):
        """Start a code load that holds the dispatcher for a while, and show it is running."""
        rng = np.random.default_rng(self.seed + slot)
        chips = rng.integers(0, 2, BIG_LOAD_CHIPS, dtype=np.uint8)
        src = CODE_BASE + 0x10_0000 * slot
        self.mem.write(src, codes.pack_chips(chips))
        self.read_backpressure(0.9)
        number = await self.push_numbered(commands.code_load(slot, src, BIG_LOAD_CHIPS))
        await ClockCycles(self.dut.core_clk, 40)
        status = await self.axil.read(regs.CMD_STATUS)
        assert (status >> 8) & 0xFF == commands.OP_CODE_LOAD, \
            f"CMD_STATUS 0x{status:08x}: the code load is not running"
        return number, chips


@pyuvm.test(timeout_time=12_000, timeout_unit="us")
class EverythingAtOnce(FullTest):
    """All units at once under 25% write-ready, with a front-end reset and a core reset in
    mid-traffic."""

    async def body(self):
        rng = np.random.default_rng(self.seed)
        n = 3 * INPUT_PER_MS
        i0, q0 = frontend.signal(rng, n, codes.code_chips(ACQ_CODE), chip_rate=1.023e6,
                                 doppler_hz=1750.0, code_phase_chips=400.25, cn0_dbhz=48.0)
        i1, q1 = frontend.noise(rng, n)
        await self.bring_up(samples=frontend.sample_words(i0, q0, i1, q1))
        self.mem.seed(self.seed)
        self.mem.backpressure("quarter")
        await self.axil.write_ok(regs.IRQ_ENABLE, ALL_IRQ)
        channels = list(range(CHANNELS))
        self.progress("full run with %d channels, AXI write-ready at 25%%", CHANNELS)
        await self.traffic(channels, rng)
        await self.core_reset_in_flight()

    async def traffic(self, channels, rng):
        # Load a secondary code, a Legendre table and a memory code
        await self.load_secondary(1, [0, 1, 1, 0, 1, 0, 0])
        await self.build_table(TABLE_SLOT)
        memory = rng.integers(0, 2, 1023, dtype=np.uint8)
        await self.load_code(MEMORY_SLOT, CODE_BASE, memory)

        # Queue an acquisition job that captures while everything else starts
        await self.expect(commands.chan_code(regs.ACQ_CHANNEL, ACQ_CODE), TAKEN)
        capture = await self.sample_count() + 1500
        await self.acq_job(1, 0, *ACQ_BINS, 1023, True, capture)

        # Start epochs, PPS and the channels
        start = await self.sample_count() + 9000
        self.epoch_first = start + 1000
        await self.expect(commands.epoch(EPOCH_PERIOD, self.epoch_first), TAKEN)
        self.scoreboard.epoch(self.epoch_first, EPOCH_PERIOD, 64)
        await self.expect(commands.pps(start + 3000, 5, PPS_PERIOD, 4), TAKEN)
        firsts = await self.start_plan(start, channels, len(memory))
        ready = await self.sample_count()
        assert ready < start, f"dispatcher busy until sample {ready}, channels start at {start}"
        self.start_loop_model(ready)
        self.progress("%d channels start at sample %d (%d loop, %d bit sync)", len(channels), start,
                      len(self.loop_channels), sum(channel_kind(c) == "bitsync" for c in channels))

        # Start bit sync on several channels, two of them held past the front-end reset by a
        # minimum of 60 sums
        syncing = [c for c in channels if channel_kind(c) == "bitsync"]
        await self.wait_count(start + PERIOD_127)
        await self.push_bitsyncs(syncing[:2], 6, 12, start)
        await self.push_bitsyncs(syncing[2:], 60, 60, start)

        # Follow the interrupt through PPS and time-mark bits
        rises = int(self.dut.pps_rises.value)

        async def pps_edge():
            while int(self.dut.pps_rises.value) == rises:
                await ClockCycles(self.dut.core_clk, 64)

        await self.check_irq_follows(1 << regs.IRQ_PPS, pps_edge)
        mark = {}

        async def time_mark():
            mark["cycle"] = await self.harness.pulse_time_mark()

        await self.check_irq_follows(1 << regs.IRQ_TIME_MARK, time_mark)
        await self.axil.write_ok(regs.IRQ_ENABLE, ALL_IRQ)
        mark_count = await self.axil.read64(regs.TIME_MARK_LO)
        self.progress("PPS and time-mark interrupts seen, mark at sample %d", mark_count)

        # Reset the front end in mid-capture, with a code load and bit sync in flight
        await self.wait_count(capture + INPUT_PER_MS // 2)
        status = await self.axil.read(regs.STATUS)
        assert status >> 12 & 1, f"STATUS 0x{status:x}: the acquisition job is not running"
        running = [c for c in syncing[2:] if (await self.axil.read(regs.chan_status(c))) >> 7 & 1]
        assert running == syncing[2:], f"bit sync not running on {set(syncing[2:]) - set(running)}"
        load_number, big = await self.big_load(BIG_LOAD_SLOTS[0])
        access = {}

        async def first_access():
            await RisingEdge(self.dut.fe_rst_n)
            released = int(self.dut.core_cycles.value)
            access["value"] = await self.axil.read(regs.ID)
            access["cycles"] = int(self.dut.core_cycles.value) - released

        async def during():
            access["task"] = cocotb.start_soon(first_access())

        frozen = await self.fe_reset_and_recalibrate(hold_cycles=6, during=during)
        assert capture < frozen < capture + INPUT_PER_MS, \
            f"front-end reset at sample {frozen}, outside the capture from {capture}"
        await access["task"]
        assert access["value"] == regs.ID_VALUE and access["cycles"] <= 12, \
            f"read after the front-end reset: {access}"
        self.progress("front-end reset at sample %d, read in the first cycle after it took %d "
                      "cycles", frozen, access["cycles"])
        found = await self.outcomes([load_number], timeout_cycles=2_000_000)
        assert found[load_number] == DONE, f"code load across the front-end reset: {found}"
        self.code_ram.load(BIG_LOAD_SLOTS[0], big)
        self.read_backpressure(0)

        # Restart one channel, right after a boundary, on the code loaded across the reset
        extra = max(c for c in channels if channel_kind(c) == "lfsr")
        now = await self.sample_count()
        boundary = self.next_boundary(extra, now + 64)
        await self.wait_count(boundary + 16)
        self.numbers.append(await self.push_numbered(commands.chan_stop(extra)))
        await self.expect_taken()
        stopped = await self.sample_count()
        assert stopped + 16 < boundary + PERIOD_1023, f"CHAN_STOP reached sample {stopped}"
        self.scoreboard.stop(extra, stopped)
        firsts[extra] = await self.start_code(extra, codes.mem(BIG_LOAD_SLOTS[0], BIG_LOAD_CHIPS),
                                              stopped + 4096, code_rate=rate(0.45),
                                              chip=BIG_LOAD_CHIPS - 500, spacing=3)
        await self.expect_taken()

        # Compare the record of the job that the front-end reset ended, then every record
        got = await self.wait_acq(1, INPUT_PER_MS * regs.FE_RATIO + 800_000)
        ended = self.acq_model.front_end_reset(1, ACQ_BINS[2], 1, 1, ACQ_BINS[0], ring_seq=0)
        self.compare_acq(got, ended)
        now = await self.sample_count()
        await self.wait_count(max(firsts.values()) + 500)
        compared = await self.check_dumps(margin_samples=1500)
        await self.rings[regs.RING_MEAS].drain()
        await self.events.drain()
        drained = await self.sample_count()
        plain = [c for c in self.scoreboard.models if c not in self.loop_channels]
        measured = self.compare_measurements(plain, now)
        loops = self.check_loop_invariants()
        self.compare_loop_channels(now, drained)
        syncs = self.check_bitsync_events(drained)
        self.progress("%d dumps and %d measurements bit-exact, %d loop boundaries placed, %d bit "
                      "syncs as the model", compared, measured, loops, syncs)
        assert syncs >= 2, f"only {syncs} bit-sync results to compare"
        assert loops > 0, "no epoch of a loop channel fell before its last dump, so no loop " \
            "boundary was placed"

        # Check the events of the run
        self.check_quiet()
        lost = self.events_of(records.EV_SAMPLE_DISCONTINUITY)
        assert len(lost) == 1 and lost[0].fields()["fe_reset"] == 1, \
            f"discontinuity events {[e.fields() for e in lost]}"
        marks = self.events_of(records.EV_TIME_MARK)
        assert [m.sample_count for m in marks] == [mark_count], f"time-mark events {marks}"
        epochs = [(e.fields()["number"], e.fields()["count"]) for e in self.events_of(records.EV_EPOCH)]
        assert epochs == [(k, self.epoch_first + k * EPOCH_PERIOD) for k in range(len(epochs))] \
            and len(epochs) >= 6, f"epoch events {epochs[:4]} ... ({len(epochs)})"
        locks = self.events_of(records.EV_LOCK)
        assert all(r.channel in self.loop_channels and r.fields()["gen"] == 1 for r in locks), \
            f"LOCK events off the loop channels: {[(r.channel, r.word1) for r in locks]}"
        done = {r.fields()["opcode"] for r in self.events_of(records.EV_CMD_DONE)}
        assert done == {commands.OP_SECONDARY_LOAD, commands.OP_LEGENDRE_BUILD,
                        commands.OP_CODE_LOAD}, f"CMD_DONE opcodes {done}"
        self.check_acq_done([ended])

        # Check losses, error bits and the interrupt
        losses = [c for c in range(CHANNELS) if await self.axil.read(regs.chan_loss(c))]
        assert not losses, f"channels with lost dumps or copies: {losses}"
        err = await self.axil.read(regs.ERR_STATUS)
        assert err & ~(1 << regs.ERR_SAMPLE_GAP) == 1 << regs.ERR_DISCONTINUITY, \
            f"ERR_STATUS 0x{err:x} after the run"
        irq = await self.axil.read(regs.IRQ_STATUS)
        assert irq & 0x1F == 0x1F and int(self.dut.irq.value) == 1, \
            f"IRQ_STATUS 0x{irq:x}, irq_o {int(self.dut.irq.value)}"
        await self.axil.write_ok(regs.ERR_STATUS, err)
        await self.axil.write_ok(regs.IRQ_STATUS, ALL_IRQ)
        self.progress("traffic phase passed: %d events, %d dump records", len(self.events.records),
                      len(self.dumps.records))

    async def core_reset_in_flight(self):
        """Core reset with a capture, a code load and bit sync in flight."""
        syncing = [c for c in range(CHANNELS) if channel_kind(c) == "bitsync"]
        await self.push_bitsyncs(syncing[:1], 60, 60, self.scoreboard.models[syncing[0]].start_count)
        await self.acq_job(2, 1 if self.num_bands > 1 else 0, *ACQ_BINS, 1023, True,
                           await self.sample_count() + 500)
        await self.wait_samples(600)
        _, _ = await self.big_load(BIG_LOAD_SLOTS[1])
        status = await self.axil.read(regs.STATUS)
        sync_status = await self.axil.read(regs.chan_status(syncing[0]))
        assert status >> 12 & 1 and sync_status >> 7 & 1, \
            f"STATUS 0x{status:x}, CHAN_STATUS 0x{sync_status:x}: job or bit sync not in flight"
        await self.rings[regs.RING_ACQ].poll_once()
        acq_records = len(self.rings[regs.RING_ACQ].records)

        # Reset with a read queued for the first allowed cycle
        for ring in self.rings:
            ring.enabled = False
        self.dut.player_enable.value = 0
        issues = int(self.dut.axi_issues_in_reset.value)
        release, accept, value = await self.env.reset.first_access_after_core_reset(self.axil)
        assert value == regs.ID_VALUE and accept - release == FIRST_ACCEPT_EDGE, \
            f"first access after the core reset accepted in cycle {accept - release}"
        assert int(self.dut.axi_issues_in_reset.value) == issues, "AXI4 request during core reset"
        issue = int(self.dut.axi_first_issue_cycle.value)
        assert issue <= release or issue - release >= 3, f"AXI4 request {issue - release} cycles after release"
        self.read_backpressure(0)

        # Check that nothing of the old run survives
        wrong = []
        for address in (regs.STATUS, regs.ERR_STATUS, regs.IRQ_STATUS, regs.CMD_STATUS,
                        regs.EPOCH_COUNT_LO):
            seen = await self.axil.read(address)
            if seen:
                wrong.append(f"0x{address:03x}=0x{seen:08x}")
        for channel in range(CHANNELS):
            if await self.axil.read(regs.chan_status(channel)):
                wrong.append(f"CHAN_STATUS {channel}")
        assert not wrong, "after the core reset: " + ", ".join(wrong)
        image = self.mem.read(self.rings[regs.RING_ACQ].slot_address(acq_records), 64)
        assert not any(image), "an acquisition record was written across the core reset"
        self.progress("core reset with a capture, a code load and bit sync in flight: first access "
                      "in cycle %d, every unit idle", accept - release)

    async def rings_under_fault(self, rng):
        """After the core reset: a failed write and a full ring on each ring while units run."""
        self.harness.clear_segments()
        await self.calibrate(base=0)
        self.scoreboard.build_phase()
        self.scoreboard.harness = self.harness
        self.loop_channels = {}
        self.bitsync_jobs = []
        self.code_ram = codes.CodeRam()
        self.acq_model.reset()
        self.numbers = []
        self.pushed = []
        self.job_id = 10
        self.rejections = []
        self.dumps.allow_seq_gaps = True
        # Keep the failed index 2 below each ring's depth, so that no other record shares its slot
        await self.setup_rings((3, 2, 2, 3))

        # Fail the third record of every ring
        regions = {}
        for ring in self.rings:
            low = ring.slot_address(2)
            regions[ring.ring] = (low + 8, low + 16, AxiResp.SLVERR)
            self.mem.error_region(*regions[ring.ring])
            ring.failed.add(2)
        watchers = {ring.ring: cocotb.start_soon(self.clear_after_failure(ring, regions[ring.ring]))
                    for ring in self.rings}
        for _ in range(3):
            await self.reject_filler()

        # Run the units again with a table, a memory code, five channels, bit sync, epochs and jobs
        await self.build_table(TABLE_SLOT)
        await self.load_code(MEMORY_SLOT, CODE_BASE, rng.integers(0, 2, 255, dtype=np.uint8))
        await self.expect(commands.chan_code(regs.ACQ_CHANNEL, ACQ_CODE), TAKEN)
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 512
        await self.start_code(0, codes.lfsr(5, TAPS5, 0x1F), start, code_rate=rate(0.4))
        await self.start_code(13, bitsync_code(13), start, band=band1, code_rate=CHIP_RATE)
        await self.start_code(26, weil_code(26), start, chip=WEIL_LENGTH - 3000,
                              code_rate=rate(0.45), spacing=5)
        await self.start_code(39, codes.mem(MEMORY_SLOT, 255), start, band=band1,
                              code_rate=rate(0.35), chip=100)
        await self.start_code(52, codes.lfsr(5, TAPS5, 0x0F), start, code_rate=rate(0.4),
                              loop_enable=True)
        self.loop_channels[52] = 31
        words = loop.loop_coefficients(15.0, 1.0, 31 / 0.4 / 40.92e3, spacing=15)
        self.numbers.append(await self.push_numbered(commands.chan_loop(52, words, cn0_window=10)))
        self.numbers.append(await self.push_numbered(commands.chan_update(52, loop=True)))
        await self.expect_taken()
        ready = await self.sample_count()
        assert ready < start, f"dispatcher busy until sample {ready}, channels start at {start}"
        self.start_loop_model(ready)
        self.epoch_first = start + 600
        self.epoch_period = 2000
        await self.expect(commands.epoch(self.epoch_period, self.epoch_first), TAKEN)
        self.loop_model.command(await self.sample_count(), self.pushed[-1])
        self.scoreboard.epoch(self.epoch_first, self.epoch_period, 64)
        for _ in range(3):
            await self.acq_job(self.next_job(), 0, *FAULT_BINS, 1023, False)
        await self.wait_count(start + PERIOD_127)
        await self.push_bitsyncs([13], *FAULT_BITSYNC_SUMS, start)

        # Move each ring past its failed record, which is counted, reported and skipped
        for ring in self.rings:
            await self.pass_failed(ring, watchers[ring.ring])

        # Fill each ring while firmware reads nothing, so that every record waits
        for ring in self.rings:
            await self.fill_ring(ring)

        # Account for every record as arrived, failed once or counted as lost, once the bit sync
        # has ended
        await self.wait_event(lambda r: r.event_type == records.EV_BITSYNC and r.channel == 13,
                              timeout_cycles=(FAULT_BITSYNC_SUMS[1] + 4) * PERIOD_127 * regs.FE_RATIO)
        await self.wait_samples(1000)
        upto = await self.sample_count() - 500
        for ring in self.rings:
            await ring.drain()
        await self.check_dumps_accounted()
        await self.check_measurements_accounted(upto)
        drained = await self.sample_count()
        self.compare_loop_channels(upto, drained, lossy=True)
        self.check_jobs_and_rejections()
        assert self.check_bitsync_events(drained) == 1, "no bit-sync result after the core reset"
        err = await self.axil.read(regs.ERR_STATUS)
        assert err >> regs.ERR_RING_WRITE & 0xF == 0xF, f"ERR_STATUS 0x{err:x}"
        for ring in self.rings:
            ring.check()

    def next_job(self):
        self.job_id += 1
        return self.job_id

    async def reject_filler(self):
        """A command that is rejected, which puts one waiting event into the events ring."""
        number = await self.push_numbered(commands.Command(0xEE))
        self.rejections.append(number)

    async def clear_after_failure(self, ring, region):
        """Lift the error once the ring has moved past the failed record, before it wraps."""
        while await ring.read_write_index() <= 2:
            await ClockCycles(self.dut.core_clk, 64)
        self.mem.ram.error_regions.remove(region)

    async def pass_failed(self, ring, watcher):
        name = regs.RING_NAMES[ring.ring]
        for _ in range(20_000):
            await ring.poll_once()
            if ring.write_index > 2:
                break
            if ring.ring == regs.RING_EVENT:
                await self.reject_filler()
            await ClockCycles(self.dut.core_clk, 128)
        else:
            raise AssertionError(f"{name} ring stopped at write index {ring.write_index}")
        await watcher
        count = await self.axil.read(ring.reg(regs.RING_FAIL_COUNT))
        last = await self.axil.read(ring.reg(regs.RING_LAST_FAIL))
        err = await self.axil.read(regs.ERR_STATUS)
        assert (count, last) == (1, 2), \
            f"{name} ring: RING_FAIL_COUNT {count}, RING_LAST_FAIL {last}, expected 1 and 2"
        assert err >> (regs.ERR_RING_WRITE + ring.ring) & 1, f"ERR_STATUS 0x{err:x}"
        await self.events.drain()
        errors = [r for r in self.events_of(records.EV_RING_ERROR) if r.fields()["ring"] == ring.ring]
        if ring.ring == regs.RING_EVENT:
            assert not errors, "RING_ERROR raised for the events ring itself"
        else:
            assert len(errors) == 1 and errors[0].fields()["index"] == 2 \
                and errors[0].fields()["decerr"] == 0, \
                f"{name} ring: RING_ERROR events {[e.fields() for e in errors]}"
        self.progress("%s ring: record 2 failed with SLVERR, reported and skipped", name)

    async def fill_ring(self, ring):
        name = regs.RING_NAMES[ring.ring]
        depth = 1 << ring.size_log2
        await ring.poll_once()
        ring.consume = False
        read = ring.read_index
        if ring.ring == regs.RING_ACQ:
            for _ in range(depth + 1):
                await self.acq_job(self.next_job(), 0, *FAULT_BINS, 1023, False)
        elif ring.ring == regs.RING_EVENT:
            for _ in range(depth + 2):
                await self.reject_filler()
        for _ in range(4000):
            status = await self.axil.read(regs.STATUS)
            if status >> (8 + ring.ring) & 1:
                break
            await ClockCycles(self.dut.core_clk, 128)
        else:
            raise AssertionError(f"{name} ring never reported full in STATUS")
        written = await ring.read_write_index()
        assert written == read + depth, f"{name} ring full at write index {written}, read index {read}"
        self.progress("%s ring full at write index %d", name, written)
        await self.wait_samples(200)
        ring.consume = True
        await ring.drain()
        await self.events.drain()
        full = [r for r in self.events_of(records.EV_RING_FULL) if r.fields()["ring"] == ring.ring]
        if not full:
            lost = await self.axil.read(regs.EVENTS_LOST_COUNT)
            assert ring.ring == regs.RING_EVENT and lost, f"no RING_FULL event of the {name} ring"
            self.progress("RING_FULL of the events ring counted in EVENTS_LOST_COUNT (%d)", lost)
        status = await self.axil.read(regs.STATUS)
        assert not status >> (8 + ring.ring) & 1, f"{name} ring still full after draining"

    async def check_dumps_accounted(self):
        """Dump copies missing from the ring are the failed record or counted in CHAN_LOSS."""
        missing = 0
        for (channel, gen), dumps in list(self.scoreboard.dumps.items()):
            seqs = {r.seq for r in dumps}
            gaps = sorted(set(range(max(seqs) + 1)) - seqs) if seqs else []
            for seq in gaps:
                self.scoreboard.excused.add((channel, seq))
            missing += len(gaps)
        counted = 0
        for channel in (0, 13, 26, 39, 52):
            loss = await self.axil.read(regs.chan_loss(channel))
            assert loss & 0xFFFF == 0, f"channel {channel}: CHAN_LOSS 0x{loss:08x} shows slice losses"
            counted += loss >> 16
        assert missing == counted + 1, \
            f"{missing} dump copies missing, {counted} counted in CHAN_LOSS plus 1 failed record"
        compared = await self.check_dumps()
        self.progress("%d dumps bit-exact, %d copies counted lost, 1 failed record", compared,
                      counted)

    async def check_measurements_accounted(self, upto):
        epochs = sum(1 for k in range(64) if self.epoch_first + k * self.epoch_period < upto)
        expected = 5 * epochs
        delivered = [m for m in self.rings[regs.RING_MEAS].records
                     if self.epoch_first + m.epoch_number * self.epoch_period < upto]
        lost = await self.axil.read(regs.MEAS_LOST_COUNT)
        assert len(delivered) + 1 + lost == expected, \
            f"measurements: {len(delivered)} delivered, 1 failed, {lost} counted lost, " \
            f"{expected} taken"
        board = self.scoreboard
        for m in delivered:
            if m.channel in self.loop_channels:
                continue
            count = self.epoch_first + m.epoch_number * self.epoch_period
            want = [x for x in board.models[m.channel].measurements if x.count == count]
            assert want, f"channel {m.channel}: no model measurement at {count}"
            want[0].epoch_number = m.epoch_number
            expected_record = records.MeasRecord.from_measurement(want[0], m.ring_seq)
            assert expected_record.key() == m.key(), \
                f"channel {m.channel} epoch {count}: seen {m.key()}, model {expected_record.key()}"
        self.progress("measurements: %d delivered bit-exact, 1 failed, %d counted lost", len(delivered),
                      lost)

    def check_jobs_and_rejections(self):
        acq_ring = self.rings[regs.RING_ACQ]
        jobs = [r.job_id for r in acq_ring.records]
        want = [j for j in range(11, self.job_id + 1)]
        assert jobs == [j for k, j in enumerate(want) if k != 2], \
            f"acquisition records of jobs {jobs}, pushed {want} (the third failed)"
        for record in acq_ring.records:
            expected = self.acq_model.run(record.job_id, 0, 1, 1, *FAULT_BINS, codes.code_chips(ACQ_CODE),
                                          1023, record.ring_seq)
            self.compare_acq(record, expected)
        self.check_acq_done([self.acq_model.run(job, 0, 1, 1, *FAULT_BINS, codes.code_chips(ACQ_CODE),
                                                1023, k) for k, job in enumerate(want)])
        seen = {r.fields()["number"] for r in self.events_of(records.EV_CMD_REJECTED)
                if r.fields()["cause"] == 1}
        missing = [n for n in self.rejections if n not in seen]
        assert len(missing) == 1 and missing[0] == self.rejections[2], \
            f"rejections {self.rejections} missing {missing}, only the third may be the failed record"


@pyuvm.test(timeout_time=6_000, timeout_unit="us")
class RingsUnderFault(EverythingAtOnce):
    """After a core reset, a failed write and a full ring on each ring while the units run. It
    runs apart from the traffic of the full run, which the simulator takes long over."""

    async def body(self):
        rng = np.random.default_rng(self.seed)
        await self.bring_up()
        self.mem.seed(self.seed)
        self.mem.backpressure("quarter")
        await self.axil.write_ok(regs.IRQ_ENABLE, ALL_IRQ)

        # Reset the core with the rings and the player stopped, as the full run leaves them
        for ring in self.rings:
            ring.enabled = False
        self.dut.player_enable.value = 0
        await self.harness.core_reset(hold_cycles=10)
        self.axil.forget()
        await ClockCycles(self.dut.core_clk, 8)
        await self.rings_under_fault(rng)
