# Top-level tests of LFSR, Weil and memory codes

import dataclasses

import galois
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from env import regs
from env.env import AzTest
from azmodel import acq, codes, commands, frontend, records

PRIME = 10_223
WEIL_LENGTH = PRIME + 7
TABLE_SLOTS = (4, 125)
WINDOW_CHIPS = 32
INPUT_PER_MS = 40_920
CODE_BASE = 0x0100_0000
CAUSES = {1: "BAD_OPCODE", 2: "BAD_CHANNEL", 3: "BAD_ARGUMENT", 4: "UNIT_ABSENT",
          5: "CHANNEL_BUSY", 6: "CHANNEL_IDLE", 7: "SLOT_IN_USE", 8: "QUEUE_FULL",
          9: "LOAD_ERROR", 10: "NO_CODE"}
DONE = "done"
TAKEN = "taken"


def rate(chips_per_sample):
    return int(chips_per_sample * 2**32)


def legendre_from_galois(p):
    return np.array([1 if galois.legendre_symbol(k, p) == 1 else 0 for k in range(p)],
                    dtype=np.uint8)


def first_boundary(start, chip, fraction, code_rate, length):
    """Sample at which a channel started at chip and fraction first wraps to chip 0."""
    return start + -(-((length - chip) * 2**32 - fraction) // code_rate)


class CodesTest(AzTest):
    """Commands checked by number, a mirrored code RAM, and a watched AXI read channel."""

    rings_log2 = (10, 8, 4, 8)

    def connect_phase(self):
        super().connect_phase()
        self.code_ram = codes.CodeRam()
        self.numbers = []
        self.bursts = []
        self.read_errors = []
        self.read_error_hits = 0
        self.acq_model = acq.AcqEngine()
        self.watch_reads()

    def watch_reads(self):
        """Record every read burst and answer reads inside an error region with an error."""
        read_if = self.mem.ram.read_if
        plain_recv = read_if.ar_channel.recv
        plain_read = read_if._read
        plain_send = read_if.r_channel.send
        failing = []

        async def recv():
            ar = await plain_recv()
            self.bursts.append(dict(id=int(getattr(ar, "arid", 0)), address=int(ar.araddr),
                                    beats=int(getattr(ar, "arlen", 0)) + 1,
                                    size=int(getattr(ar, "arsize", 3)),
                                    burst=int(getattr(ar, "arburst", 1))))
            return ar

        async def read(address, length):
            for low, high, resp in self.read_errors:
                if low <= address < high:
                    failing.append(resp)
                    raise IOError("read error region")
            return await plain_read(address, length)

        async def send(beat):
            if failing:
                beat.rresp = failing.pop(0)
                self.read_error_hits += 1
            await plain_send(beat)

        read_if.ar_channel.recv = recv
        read_if._read = read
        read_if.r_channel.send = send

    def read_backpressure(self, busy):
        read_if = self.mem.ram.read_if
        for channel in (read_if.ar_channel, read_if.r_channel):
            channel.clear_pause_generator()
            channel.pause = False
            if busy:
                channel.set_pause_generator(self._pauses(busy))

    def _pauses(self, busy):
        while True:
            yield self.rng.random() < busy

    # Commands by number

    async def push_numbered(self, command):
        return (await self.command(command)) >> 16

    async def outcomes(self, numbers, timeout_cycles=400_000):
        """Outcome of each command number once the dispatcher is idle: done, taken or a cause."""
        await self.axil.wait_dispatcher_idle(timeout_cycles)
        await self.events.drain()
        seen = {}
        for record in self.events.records:
            if record.event_type == records.EV_CMD_DONE:
                seen.setdefault(record.fields()["number"], []).append(DONE)
            elif record.event_type == records.EV_CMD_REJECTED:
                seen.setdefault(record.fields()["number"], []).append(
                    CAUSES.get(record.fields()["cause"], record.fields()["cause"]))
            elif record.event_type == records.EV_LATE_START:
                seen.setdefault(record.fields()["number"], []).append("LATE_START")
        result = {}
        for number in numbers:
            found = seen.get(number & 0xFFFF, [TAKEN])
            assert len(found) == 1, f"command #{number} raised {found}"
            result[number] = found[0]
        return result

    async def expect(self, command, want, timeout_cycles=400_000):
        number = await self.push_numbered(command)
        got = (await self.outcomes([number], timeout_cycles))[number]
        assert got == want, f"{command.name} #{number}: expected {want}, got {got}"
        return number

    async def expect_taken(self):
        found = await self.outcomes(self.numbers)
        wrong = {n: o for n, o in found.items() if o != TAKEN}
        assert not wrong, f"commands not taken: {wrong}"
        self.numbers = []

    async def require_weil(self, absent_plan):
        """True in a build with az_weil; otherwise check the plan's rejections and return False."""
        config = await self.axil.read(regs.CONFIG)
        assert (config >> 2) & 1 == self.has_weil, \
            f"CONFIG 0x{config:08x} does not report HAS_WEIL = {self.has_weil}"
        if self.has_weil:
            return True
        for command, cause in absent_plan:
            await self.expect(command, cause)
        self.progress("build without az_weil: %d commands rejected as specified", len(absent_plan))
        return False

    # Code RAM

    async def build_table(self, slot, prime=PRIME):
        await self.expect(commands.legendre_build(slot, prime), DONE, timeout_cycles=4_000_000)
        self.code_ram.build_legendre(slot, prime)
        self.progress("Legendre table of %d built in slots %d to %d", prime, slot,
                      slot + -(-prime // codes.CODE_RAM_SLOT_CHIPS) - 1)

    async def load_code(self, slot, src, chips, want=DONE):
        chips = np.asarray(chips, dtype=np.uint8)
        self.mem.write(src, codes.pack_chips(chips))
        first = len(self.bursts)
        number = await self.expect(commands.code_load(slot, src, len(chips)), want)
        self.check_bursts(self.bursts[first:], src, -(-len(chips) // 64))
        if want == DONE:
            self.code_ram.load(slot, chips)
        return number

    def check_bursts(self, bursts, src, words):
        """Every word read exactly once, in 8-byte INCR beats of ID 0 inside one 4 KB page."""
        addresses = []
        for b in bursts:
            assert (b["id"], b["size"], b["burst"]) == (0, 3, 1), f"read burst {b}"
            last = b["address"] + 8 * b["beats"] - 1
            assert b["address"] % 8 == 0 and b["address"] >> 12 == last >> 12, \
                f"read burst at 0x{b['address']:x} of {b['beats']} beats crosses 4 KB"
            addresses += range(b["address"], last + 1, 8)
        want = list(range(src, src + 8 * words, 8))
        assert sorted(addresses) == want, \
            f"{len(addresses)} words read from 0x{min(addresses, default=0):x}, expected {words} " \
            f"from 0x{src:x}"

    # Channels

    async def start_code(self, channel, code, start, band=0, chip=0, fraction=0, code_rate=0,
                         carrier_rate=0, carrier_phase=0, spacing=15, dump_periods=1,
                         sec_index=0, loop_enable=False):
        """CHAN_CODE and CHAN_START by number, mirrored in the scoreboard with the code RAM
        unless the loop engine steers the channel."""
        self.numbers.append(await self.push_numbered(commands.chan_code(channel, code)))
        self.numbers.append(await self.push_numbered(commands.chan_start(
            channel, band, carrier_rate, code_rate, fraction, chip, start, carrier_phase, spacing,
            loop_enable=loop_enable, sec_index=sec_index, dump_periods=dump_periods)))
        if loop_enable:
            self.scoreboard.unmodelled.add(channel)
            return first_boundary(start, chip, fraction, code_rate, code.length)
        secondary = self.secondaries[code.sec_slot] if code.sec_enable else None
        self.scoreboard.start(channel, code, start, band=band, chip=chip, fraction=fraction,
                              code_rate=code_rate, carrier_rate=carrier_rate,
                              carrier_phase=carrier_phase, spacing=spacing,
                              dump_periods=dump_periods, secondary=secondary,
                              sec_index=sec_index, ram=self.code_ram)
        return first_boundary(start, chip, fraction, code_rate, code.length)

    # Acquisition

    async def acq_job(self, job_id, band, first_hz, step_hz, bins, chips_per_ms, capture,
                      capture_count=0):
        await self.expect(commands.acq(band, 1, 1, first_hz, step_hz, bins, chips_per_ms,
                                       job_id=job_id, capture=capture,
                                       capture_count=capture_count), TAKEN)
        self.progress("ACQ job %d queued: %d bins from %d Hz%s", job_id, bins, first_hz,
                      f", capture at sample {capture_count}" if capture else ", held snapshot")

    async def wait_acq(self, job_id, timeout_cycles, poll=2048):
        ring = self.rings[regs.RING_ACQ]
        for _ in range(timeout_cycles // poll + 1):
            await ring.poll_once()
            for record in ring.records:
                if record.job_id == job_id:
                    return record
            await ClockCycles(self.dut.core_clk, poll)
        raise AssertionError(f"no acquisition record of job {job_id} after {timeout_cycles} cycles")

    def compare_acq(self, got, want):
        fields = ("ring_seq", "job_id", "status", "bins", "coh", "noncoh", "snapshot_count",
                  "noise_floor", "peaks", "first_bin_hz", "invalid_samples", "saturated_frames")
        diff = [f"{f}: got {getattr(got, f)}, expected {getattr(want, f)}" for f in fields
                if getattr(got, f) != getattr(want, f)]
        self.progress("job %d: peak %s, noise floor %d, %s", got.job_id, got.peaks[0],
                      got.noise_floor, "as the model" if not diff else "DIFFERS from the model")
        assert not diff, f"job {got.job_id}: " + "; ".join(diff)


# The C/A code's G1 register alone as an m-sequence, staged with B stages values that B enable
# 0 leaves unread, next to a C/A Gold code whose B register is read
G1_SEQUENCE = codes.lfsr(10, codes.GPS_G1_TAPS, 0x3FF, length=1023)
UNREAD_B_STAGES = {5: 0, 18: 1, 31: 18, 44: 31}
GOLD_CHANNEL = 57
GOLD_PRN = 7
LFSR_RATE = 0.45
SIGNAL_HZ = 250.0

# Chip of both bands' codes at the first played word. The channels start about 540 words in,
# about 120 chips before the period end, so that the second dump closes early.
SIGNAL_FIRST_CHIP = 660


@pyuvm.test(timeout_time=3_000, timeout_unit="us")
class UnreadBStages(CodesTest):
    """The G1 m-sequence with B enable 0 and B stages 0, 1, 18 and 31 beside a C/A Gold code,
    each channel started on a played signal that carries its code, with every command taken and
    every dump bit-exact."""

    def signal_words(self, n):
        """Noise with the m-sequence on band 0 and the Gold code on band 1."""
        rng = np.random.default_rng(self.seed)
        bands = [frontend.signal(rng, n, codes.code_chips(code),
                                 chip_rate=LFSR_RATE * frontend.FS, cn0_dbhz=66.0,
                                 doppler_hz=SIGNAL_HZ, code_phase_chips=SIGNAL_FIRST_CHIP)
                 for code in (G1_SEQUENCE, codes.gps_ca(GOLD_PRN))]
        return frontend.sample_words(bands[0][0], bands[0][1], bands[1][0], bands[1][1])

    def on_signal(self, count, length):
        """Start settings that put a channel on the played signal at sample count."""
        segment = self.harness.segments[-1]
        index = segment["zero_edge"] + count - segment["first_edge"]
        assert 0 <= index < segment["length"], f"sample {count} outside the first play"
        position = SIGNAL_FIRST_CHIP + index * LFSR_RATE
        return dict(chip=int(position) % length, fraction=int(position % 1 * 2**32),
                    code_rate=rate(LFSR_RATE), carrier_rate=round(SIGNAL_HZ / frontend.FS * 2**32),
                    carrier_phase=int(SIGNAL_HZ * index / frontend.FS % 1 * 2**32))

    async def body(self):
        await self.bring_up(samples=self.signal_words(1 << 14))
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 512

        # Stage and start each channel on its own signal
        plan = [(channel, dataclasses.replace(G1_SEQUENCE, b_stages=stages), 0)
                for channel, stages in UNREAD_B_STAGES.items()]
        plan.append((GOLD_CHANNEL, codes.gps_ca(GOLD_PRN), band1))
        boundaries = {}
        for channel, code, band in plan:
            boundaries[channel] = await self.start_code(channel, code, start, band=band,
                                                        spacing=7,
                                                        **self.on_signal(start, code.length))
            self.progress("channel %d: band %d, B enable %d, B stages %d", channel, band,
                          code.b_enable, code.b_stages)
        await self.expect_taken()
        self.progress("%d CHAN_CODE and CHAN_START commands taken", 2 * len(plan))

        # Run to the second boundary and compare every dump
        period = int(np.ceil(G1_SEQUENCE.length / LFSR_RATE))
        await self.wait_count(max(boundaries.values()) + period + 64)
        compared = await self.check_dumps()
        counts = {c: len(self.scoreboard.dumps[(c, 1)]) for c, *_ in plan}
        self.progress("dumps per channel: %s", counts)
        assert all(n >= 2 for n in counts.values()), f"a channel delivered too few dumps: {counts}"
        for channel, boundary in boundaries.items():
            first = self.scoreboard.dumps[(channel, 1)][0]
            assert first.short and first.boundary_count == boundary, \
                f"channel {channel}: first dump {first}, expected a short dump closed at {boundary}"

        # Check that each channel on a band that carries its code sits on the correlation peak
        carried = [c for c, _, band in plan if c != GOLD_CHANNEL or band == 1]
        for channel in carried:
            dumps = self.scoreboard.dumps[(channel, 1)]
            prompt = np.mean([abs(d.tap("prompt")) ** 2 for d in dumps])
            late = np.mean([abs(d.tap("very_late")) ** 2 for d in dumps])
            assert prompt > 2 * late, \
                f"channel {channel} shows no correlation peak: prompt power {prompt:.0f}, " \
                f"very late {late:.0f}"
        self.progress("%d dumps bit-exact on %d channels, %d of them on their correlation peak",
                      compared, len(plan), len(carried))


# Weil channels: channel, band, table slot, shift, insertion, inserted chips, start chip, rate,
# spacing, BOC. Every start chip lies less than 2,700 chips before the period end, so the first
# (short) dump holds the insertion and the second Legendre term's wrap where they fall after it.
WEIL_PLAN = [
    (5, 0, 4, 1010, 9213, 0b0110100, 8800, 0.45, 15, 0),
    (18, 1, 4, 2500, 10205, 0b1110001, 7600, 0.49, 7, 0),
    (31, 0, 4, 3, 10222, 0b0110100, 9700, 0.40, 3, 1),
    (44, 1, 125, 1, 7997, 0b1111111, 7800, 0.48, 0, 0),
    (57, 0, 125, 5111, 9597, 0b0000001, 9000, 0.30, 11, 0),
    (70, 1, 125, 777, 100, 0b1011010, 9300, 0.45, 15, 0),
    (83, 0, 4, PRIME - 1, 9981, 0b0110100, 9500, 0.49, 5, 0),
]


def weil_features(shift, insert_at):
    """Code chips of the insertion's window boundary and of the second term's Legendre wrap."""
    wrap_k = PRIME - shift
    wrap_chip = wrap_k if wrap_k < insert_at else wrap_k + 7
    straddle = (insert_at // WINDOW_CHIPS + 1) * WINDOW_CHIPS
    return (straddle if straddle < insert_at + 7 else None), wrap_chip


@pyuvm.test(timeout_time=3_000, timeout_unit="us")
class WeilCodes(CodesTest):
    """Weil codes of prime 10,223 from two built tables on both bands, bit-exact, with the
    inserted chips across a window boundary and the Legendre wrap inside the run."""

    async def body(self):
        await self.bring_up()
        channel, _, slot, shift, insert_at, bits, chip, *_ = WEIL_PLAN[0]
        weil = codes.weil(PRIME, shift, insert_at, bits, table_slot=slot)
        start = 1 << 40
        if not await self.require_weil([
                (commands.legendre_build(slot, PRIME), "UNIT_ABSENT"),
                (commands.chan_code(channel, weil), "UNIT_ABSENT"),
                (commands.chan_start(channel, 0, 0, rate(0.45), 0, chip, start), "NO_CODE")]):
            return

        # Check the model's table against galois, then build both tables
        assert np.array_equal(codes.legendre_table(PRIME), legendre_from_galois(PRIME)), \
            "the model's Legendre table differs from galois"
        for slot in TABLE_SLOTS:
            await self.build_table(slot)

        # Start every channel on its own shift and insertion point
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 512
        boundaries = {}
        for channel, band, slot, shift, insert_at, bits, chip, chips_per_sample, spacing, boc \
                in WEIL_PLAN:
            straddle, wrap_chip = weil_features(shift, insert_at)
            inside = [c for c in (straddle, wrap_chip) if c is not None and chip <= c]
            code = codes.weil(PRIME, shift, insert_at, bits, table_slot=slot, boc=boc)
            boundaries[channel] = await self.start_code(
                channel, code, start, band=band * band1, chip=chip, code_rate=rate(chips_per_sample),
                carrier_rate=rate(0.0013 * channel), spacing=spacing)
            self.progress("channel %d: shift %d, insertion %d across chip %s, Legendre wrap at "
                          "chip %d, start chip %d, first boundary %d", channel, shift, insert_at,
                          straddle, wrap_chip, chip, boundaries[channel])
            assert inside, f"channel {channel} reaches neither feature in its first dump"
        await self.expect_taken()

        # Compare every dump up to past the last first boundary
        await self.wait_count(max(boundaries.values()) + 64)
        compared = await self.check_dumps()
        for channel, boundary in boundaries.items():
            dumps = self.scoreboard.dumps[(channel, 1)]
            assert dumps and dumps[0].short and dumps[0].boundary_count == boundary, \
                f"channel {channel}: first dump {dumps[:1]}, expected a short dump closed at {boundary}"
        self.progress("%d Weil dumps bit-exact on %d channels", compared, len(WEIL_PLAN))


@pyuvm.test(timeout_time=3_000, timeout_unit="us")
class MemoryCodes(CodesTest):
    """Memory codes of 31 to 1,023 chips loaded under AXI read backpressure, then tracked on
    both bands bit-exact, with BOC, a secondary code and two channels on one code."""

    async def body(self):
        await self.bring_up()
        if not await self.require_weil([
                (commands.code_load(0, CODE_BASE, 31), "UNIT_ABSENT"),
                (commands.chan_code(2, codes.mem(0, 31)), "UNIT_ABSENT"),
                (commands.chan_start(2, 0, 0, rate(0.4), 0, 0, 1 << 40), "NO_CODE"),
                (commands.chan_code(regs.ACQ_CHANNEL, codes.mem(20, 1023)), "UNIT_ABSENT"),
                (commands.acq(0, 1, 1, 750, 500, 2, 1023), "NO_CODE")]):
            return

        # Load four codes, one of them from a source that crosses a 4 KB page
        self.read_backpressure(0.5)
        rng = np.random.default_rng(self.seed)
        loads = [(0, CODE_BASE, 31), (64, CODE_BASE + 0x2000, 255),
                 (127, CODE_BASE + 0x6008, 511), (9, CODE_BASE + 0x3FF0, 1023)]
        for slot, src, length in loads:
            await self.load_code(slot, src, rng.integers(0, 2, length, dtype=np.uint8))
            self.progress("%d chips loaded into slot %d from 0x%x under read backpressure",
                          length, slot, src)
        await self.load_secondary(0, [1, 0, 0, 1, 1])
        self.read_backpressure(0)

        # Track them, with two channels on the 1,023-chip code
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 512
        plan = [
            (2, codes.mem(0, 31), 0, dict(code_rate=rate(0.4), chip=5)),
            (15, codes.mem(64, 255, boc=2), band1, dict(code_rate=rate(0.35), chip=200, spacing=9,
                                                         carrier_rate=rate(-0.003))),
            (28, codes.mem(127, 511), 0, dict(code_rate=rate(0.45), chip=510,
                                              fraction=0xFFFF_0000, spacing=4, dump_periods=2)),
            (41, codes.mem(9, 1023), band1, dict(code_rate=rate(0.45), chip=1000, spacing=11,
                                                 carrier_rate=rate(0.0071))),
            (54, codes.mem(64, 255, sec_slot=0), 0, dict(code_rate=rate(0.3), chip=17, sec_index=3,
                                                        spacing=6)),
            (103, codes.mem(9, 1023), 0, dict(code_rate=rate(0.45), spacing=0)),
        ]
        for channel, code, band, kwargs in plan:
            await self.start_code(channel, code, start, band=band, **kwargs)
        await self.expect_taken()
        self.progress("%d memory-code channels start at sample %d", len(plan), start)

        # Run three periods of the 1,023-chip code at 0.45 chips a sample
        await self.wait_count(start + 3 * round(1023 / 0.45) + 100)
        compared = await self.check_dumps()
        counts = {c: len(self.scoreboard.dumps[(c, 1)]) for c, *_ in plan}
        self.progress("dumps per channel: %s", counts)
        assert all(n >= 3 for n in counts.values()), f"a channel delivered too few dumps: {counts}"
        assert compared >= 40, f"only {compared} dumps compared"


# Refill deadline of a window half at 10.23 Mcps, as the formal verification document states it
REFILL_DEADLINE_CYCLES = 1456
REFILL_CHANNELS = 104
REFILL_RUN_SAMPLES = 512


@pyuvm.test(timeout_time=1_500, timeout_unit="us")
class RefillMax(CodesTest):
    """CODE_REFILL_MAX with every channel refilling at 10.23 Mcps (half of them on Weil codes in
    a build with az_weil): 0 before any channel runs, nonzero and within the refill deadline
    while they run and once they have stopped, and 0 on the next read, because no refill ran
    between the two reads. Every channel starts on the same chip and sample with the same tap
    spacing, so all of them free a window half in the same slot and the refills queue behind
    each other."""

    async def read_refill_max(self, name):
        value = await self.axil.read(regs.CODE_REFILL_MAX)
        assert value >> 16 == 0, f"CODE_REFILL_MAX 0x{value:08x} {name}: bits above 15 set"
        self.progress("CODE_REFILL_MAX %s: %d cycles", name, value)
        return value

    async def body(self):
        await self.bring_up()
        idle = await self.read_refill_max("before any channel")
        assert idle == 0, f"CODE_REFILL_MAX {idle} before any refill"
        if self.has_weil:
            await self.build_table(TABLE_SLOTS[0])

        # Start every channel on chip 2, whose first window needs no slew. Push the codes of each
        # kind and then the starts, so that few arguments change between pushes.
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 2000
        weil = [c for c in range(REFILL_CHANNELS) if self.has_weil and c % 2]
        for channel in [c for c in range(REFILL_CHANNELS) if c not in weil] + weil:
            if channel in weil:
                code = codes.weil(PRIME, 1 + 97 * channel, 9213 - channel, table_slot=TABLE_SLOTS[0])
            else:
                code = codes.gps_ca(channel % 32 + 1)
            self.numbers.append(await self.push_numbered(commands.chan_code(channel, code)))
        for channel in range(REFILL_CHANNELS):
            self.numbers.append(await self.push_numbered(commands.chan_start(
                channel, channel % 2 * band1, rate(0.0001 * (channel % 9)), rate(0.25), 0, 2,
                start, spacing=7)))
        await self.expect_taken()
        ready = await self.sample_count()
        assert ready < start, f"dispatcher busy until sample {ready}, channels start at {start}"
        self.progress("%d channels start at sample %d", REFILL_CHANNELS, start)

        # Read while the channels run, then after they all stopped and their refills landed
        await self.wait_count(start + REFILL_RUN_SAMPLES)
        running = await self.read_refill_max("while the channels run")
        for channel in range(REFILL_CHANNELS):
            self.numbers.append(await self.push_numbered(commands.chan_stop(channel)))
        await self.expect_taken()
        await self.wait_samples(2 * REFILL_DEADLINE_CYCLES // regs.FE_RATIO + 100)
        active = [c for c in range(REFILL_CHANNELS) if await self.axil.read(regs.chan_status(c)) & 1]
        assert not active, f"channels {active} still active after CHAN_STOP"
        stopped = await self.read_refill_max("after the stops")
        again = await self.read_refill_max("read again")
        for name, value in (("while the channels run", running), ("after the stops", stopped)):
            assert 0 < value <= REFILL_DEADLINE_CYCLES, \
                f"CODE_REFILL_MAX {name} {value}, expected 1 to {REFILL_DEADLINE_CYCLES} cycles"
        assert again == 0, f"CODE_REFILL_MAX {again} on a second read with no channel running"
