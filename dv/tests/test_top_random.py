# Constrained-random host traffic

import copy

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiResp

from env import regs
from azmodel import acq, bsync, codes, commands, frontend, records
from azmodel.block import ACQ_CHANNEL, DEFAULT_PPS_PERIOD, Block
from env.env import AzTest

PHASES = 3
COMMANDS_PER_PHASE = 26
RUN_SAMPLES = 260
EV_RING_DISABLED = 0x25

# Channels that the traffic starts, and one that only stages Weil and memory codes
CHANNELS = (0, 1, 13, 14, 40, 103)
STAGE_ONLY = 50

CODE_31 = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
CODE_63 = codes.lfsr(6, codes.taps_from_exponents(6, [1]), 0x2B)
CODE_GOLD_31 = codes.gold(codes.taps_from_exponents(5, [3]), codes.taps_from_exponents(5, [1, 2, 3]),
                          0x1F, 0x05, len=31, stages_a=5, stages_b=5)
LFSR_CODES = (CODE_31, CODE_63, CODE_GOLD_31)

# System memory of code loads, secondary loads and a region whose reads fail
CODE_SOURCE = 0x0090_0000
SECONDARY_SOURCE = 0x0098_0000
FAILING_SOURCE = 0x009F_0000

# Interface specification, Clocks and resets: no AXI4-Lite transfer in reset or the four cycles
# after the release
QUIET_AFTER_RELEASE = 4

# Dispatcher time of a command where the specification gives none, and per code-load word
COMMAND_CYCLES = 64
LOAD_WORD_CYCLES = 40

# Samples after the dispatcher is seen idle by which a stop has taken effect (two slots, and the
# count read's own lag)
STOP_SLACK = 3

# Margin in samples before the count at a check, within which a dump may still be in flight
FLIGHT_SAMPLES = 60

# Polls of 256 cycles for which a held dump ring is kept until it fills
DUMP_FILL_POLLS = 16

# Leads of epoch and PPS schedules in samples, short enough that their edges fall in the phase
TIME_LEADS = (40, 120, 400)
QUIET_TIME_LEAD = 24

# Header beat of one ring slot answers an error, so the failed record leaves its slot unwritten
ERROR_RINGS = (regs.RING_DUMP, regs.RING_MEAS)

# Window of a coalescing timeout in core cycles around its setting, for the polls' own delay
TIMEOUT_EARLY = 60
TIMEOUT_LATE = 100


def outcome_of(new_events, number):
    """The dispatcher's outcome of command number from the events it raised."""
    for event in new_events:
        if event.event_type == records.EV_CMD_REJECTED:
            return ("rejected", event.fields()["cause"])
        if event.event_type == records.EV_LATE_START:
            return ("late",)
        if event.event_type == records.EV_CMD_DONE:
            return ("done",)
    return ("accepted",)


def legendre_cycles(prime):
    """Build time of the interface specification, section Code RAM."""
    buffers = -(-prime // 1024)
    sweep = -(-(prime // 2) // 8)
    return 20 + buffers * sweep + -(-prime // 64)


@pyuvm.test(timeout_time=60000, timeout_unit="us")
class RandomHostTraffic(AzTest):
    """Random commands, register traffic, ring stalls, backpressure and resets, checked against
    the block model and the interface specification."""

    rings_log2 = (3, 4, 3, 3)

    def connect_phase(self):
        super().connect_phase()
        self.errors = []
        self.read_errors = []
        self.read_error_hits = 0
        self.watch_reads()
        self.memory_image = {}
        self.pps_edges = []
        for ring in self.rings:
            ring.poison = True

    # Memory reads with errors and backpressure

    def watch_reads(self):
        read_if = self.mem.ram.read_if
        plain_read = read_if._read
        plain_send = read_if.r_channel.send
        failing = []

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

        read_if._read = read
        read_if.r_channel.send = send

    def model_memory(self, address, length):
        """What a load reads, or None when a word of it answers an error."""
        for low, high, _ in self.read_errors:
            if address < high and low < address + length:
                return None
        return self.mem.read(address, length)

    def pauses(self, busy):
        while True:
            yield self.rng.random() < busy

    def set_backpressure(self):
        """Random busy shares on every memory channel and on the host port's responses."""
        rng = self.rng
        write_if = self.mem.ram.write_if
        read_if = self.mem.ram.read_if
        host = self.axil.master
        channels = [write_if.aw_channel, write_if.w_channel, write_if.b_channel,
                    read_if.ar_channel, read_if.r_channel, host.write_if.b_channel,
                    host.read_if.r_channel, host.write_if.aw_channel, host.write_if.w_channel]
        shares = []
        for channel in channels:
            channel.clear_pause_generator()
            channel.pause = False
            busy = rng.choice((0.0, 0.0, 0.25, 0.5, 0.75))
            if busy:
                channel.set_pause_generator(self.pauses(busy))
            shares.append(busy)
        self.progress("busy shares: memory AW W B AR R %s, host B R AW W %s", shares[:5],
                      shares[5:])

    # Bring-up and model

    def new_model(self):
        self.block = Block(memory=self.model_memory)
        self.gens = {c: 0 for c in range(105)}
        self.acq_pending = []
        self.next_number = 0
        self.reject_total = 0
        self.overflow_total = 0
        self.loaded_secondary = set()
        self.stop_windows = []
        self.accounted = set()
        self.lost_counted = 0
        self.bitsync_pending = []
        self.search_pending = []
        self.finished_jobs = []
        self.job_id = 0
        self.retired_runs = False
        self.dump_failures_counted = len(self.dumps.unwritten)

    async def body(self):
        self.mem.seed(self.seed)
        self.new_model()
        await self.bring_up()
        for ring in self.rings:
            ring.allow_seq_gaps = True
        cocotb.start_soon(self.watch_pps("pps_rise_cycle", "rise"))
        cocotb.start_soon(self.watch_pps("pps_fall_cycle", "fall"))
        self.seed_memory()
        resets = self.rng.sample(("core", "front end"), 2)
        for phase in range(PHASES):
            await self.phase(phase)
            if phase == PHASES - 1:
                break
            kind = resets[phase]
            if kind == "core":
                await self.core_reset_in_traffic()
            elif kind == "front end":
                await self.front_end_reset()
        self.progress("phases done with resets %s between them", resets)
        assert not self.errors, f"{len(self.errors)} faults: " + "; ".join(self.errors[:6])

    def seed_memory(self):
        gen = np.random.default_rng(self.seed)
        self.mem.write(CODE_SOURCE, bytes(gen.integers(0, 256, 0x4000, dtype=np.uint8)))
        self.mem.write(SECONDARY_SOURCE, bytes(gen.integers(0, 256, 0x400, dtype=np.uint8)))
        self.mem.write(FAILING_SOURCE, bytes(gen.integers(0, 256, 0x400, dtype=np.uint8)))

    def fault(self, message):
        self.logger.error(message)
        self.errors.append(message)

    # Commands

    def draw(self, now):
        """One command with valid or invalid arguments, and what the check needs of it."""
        rng = self.rng
        kind = rng.choices(
            ("code", "start", "stop", "update", "loop", "load", "secondary", "legendre", "acq",
             "capture", "bitsync", "search", "epoch", "pps", "opcode"),
            weights=(4, 9, 2, 2, 1, 2, 1, 1, 3, 1, 2, 1, 1, 1, 1))[0]
        info = dict(kind=kind)
        channel = rng.choice(CHANNELS + (104, 120) if rng.random() < 0.2 else CHANNELS)
        if kind == "code":
            choice = rng.random()
            if choice < 0.6:
                target = rng.choice(CHANNELS) if rng.random() < 0.8 else 104
                code = rng.choice(LFSR_CODES)
            elif choice < 0.75:
                target = rng.choice((STAGE_ONLY, 104))
                code = codes.weil(rng.choice((31, 61, 127)), 5, 3, table_slot=rng.choice((8, 9)))
            elif choice < 0.9:
                target = rng.choice((STAGE_ONLY, 104))
                code = codes.mem(rng.choice((8, 9, 127)), rng.choice((31, 1023, 4097)))
            else:
                target = rng.choice((3, 105, 127))
                code = rng.choice((codes.lfsr(5, 0x12, 0x1F, length=1),
                                   codes.CodeDef(codes.CODE_LFSR, 31, a_stages=18, a_taps=1,
                                                 a_init=1),
                                   codes.weil(31, 0, 3), codes.weil(30, 5, 3)))
            return commands.chan_code(target, code), info
        if kind == "start":
            lead = rng.choice((-40, 0, 30, 80, 160, 320))
            start = max(now + lead, 1)
            rate = int(rng.uniform(0.25, 0.45) * 2**32)
            chip = rng.randrange(31)
            periods = rng.choice((1, 1, 2))
            if rng.random() < 0.15:
                rate, chip, periods = rng.choice(((1 << 31, chip, periods), (rate, 200, periods),
                                                  (rate, chip, 0)))
            info.update(start=start)
            return commands.chan_start(channel, rng.randrange(2), rng.getrandbits(32) & 0x00FF_FFFF,
                                       rate, rng.getrandbits(32), chip, start,
                                       rng.getrandbits(32), rng.randrange(16),
                                       dump_periods=periods), info
        if kind == "stop":
            return commands.chan_stop(channel), info
        if kind == "update":
            # A running channel's update changes its dumps at a boundary the test cannot place in
            # a burst, so the burst sends only updates that must be refused
            target = rng.choice((104, 120, STAGE_ONLY) + tuple(
                c for c in CHANNELS if not self.block.channels[c].active))
            return commands.chan_update(target, carrier_rate=rng.getrandbits(31),
                                        dump_periods=rng.choice((0, 2))), info
        if kind == "loop":
            return commands.chan_loop(channel, [rng.getrandbits(29) for _ in range(6)],
                                      cn0_window=rng.choice((0, 10))), info
        if kind == "load":
            slot = rng.choice((8, 9, 126, 127, 0))
            chips = rng.choice((64, 200, 1000, 4097, 0))
            src = rng.choice((CODE_SOURCE, CODE_SOURCE + 0x800, CODE_SOURCE + 4, FAILING_SOURCE))
            info.update(words=-(-chips // 64))
            return commands.code_load(slot, src, chips), info
        if kind == "secondary":
            slot = rng.randrange(4)
            chips = rng.choice((1, 20, 100, 2048, 2049))
            src = rng.choice((SECONDARY_SOURCE, SECONDARY_SOURCE + 4, FAILING_SOURCE))
            info.update(words=-(-chips // 64), slot=slot)
            return commands.secondary_load(slot, src, chips), info
        if kind == "legendre":
            prime = rng.choice((7, 31, 61, 127, 5, 16384))
            info.update(prime=prime)
            return commands.legendre_build(rng.choice((8, 9, 127)), prime), info
        if kind == "capture" and self.capture_drawn:
            kind = "acq"
        if kind in ("acq", "capture"):
            self.capture_drawn = self.capture_drawn or kind == "capture"
            self.job_id = (self.job_id + 1) & 0xFF
            coh = rng.choice((1, 2, 4))
            noncoh = rng.choice((1, 2, 4, 1, 0, 17))
            bins = rng.choice((1, 5, 64, 1, 0, 65))
            chips = rng.choice((1023, 1023, 31 * 33, 1023, 255, 1000))
            info.update(job_id=self.job_id, coh=coh, noncoh=noncoh, bins=bins,
                        first_bin=-rng.randrange(10000), capture=kind == "capture")
            return commands.acq(rng.randrange(2), coh, noncoh, info["first_bin"], 500, bins,
                                chips, job_id=self.job_id, capture=kind == "capture",
                                capture_count=now + (1 << 40)), info
        if kind == "bitsync":
            ppb = rng.choice((2, 5, 20, 20, 1, 21))
            minimum = rng.choice((1, 1, 1, 0, 481))
            return commands.bitsync(channel, tint_ms=1, periods_per_bit=ppb, margin=0.0,
                                    min_sums=minimum, max_sums=max(minimum, 1)), info
        if kind == "search":
            return commands.secondary_search(channel, rng.choice((2, 3, 0))), info
        if kind == "epoch":
            first = rng.choice((0, max(now - 10, 0), now + rng.choice(TIME_LEADS)))
            return commands.epoch(rng.choice((0, 37, 97, 1000)), first), info
        if kind == "pps":
            if rng.random() < 0.15:
                return commands.pps_stop(), info
            return commands.pps(max(now + rng.choice((-5,) + TIME_LEADS), 1),
                                phase=rng.choice((0, 5, 12, 13)),
                                period=rng.choice((0, 61, 50_000)),
                                width=rng.choice((1, 20, 4092, 0))), info
        return commands.Command(rng.choice((0x00, 0x0E, 0x7F, 0xFF))), info

    def command_cycles(self, cmd, info):
        """Dispatcher time that the specification gives for a command, or the test's bound."""
        if cmd.opcode == commands.OP_CHAN_START:
            return 12 * 1 + 200 + COMMAND_CYCLES
        if cmd.opcode == commands.OP_LEGENDRE_BUILD:
            return legendre_cycles(max(info.get("prime", 7), 7) & 0x3FFF) + COMMAND_CYCLES
        if cmd.opcode == commands.OP_CHAN_STOP:
            return 2 * regs.FE_RATIO + COMMAND_CYCLES
        return COMMAND_CYCLES + LOAD_WORD_CYCLES * info.get("words", 0)

    # Register traffic

    async def register_traffic(self):
        """A random register access checked against its shadow value."""
        rng = self.rng
        choice = rng.randrange(5)
        if choice == 0:
            value = rng.getrandbits(7)
            await self.axil.write_ok(regs.IRQ_ENABLE, value)
            self.irq_enable = value
            seen = await self.axil.read(regs.IRQ_ENABLE)
            if seen != value:
                self.fault(f"IRQ_ENABLE reads 0x{seen:x} after writing 0x{value:x}")
        elif choice == 1:
            value = rng.randrange(8, 16) << 8
            await self.axil.write_ok(regs.FE_CTRL, value)
            seen = await self.axil.read(regs.FE_CTRL)
            if seen != value:
                self.fault(f"FE_CTRL reads 0x{seen:x} after writing 0x{value:x}")
        elif choice == 2:
            status = await self.axil.read(regs.CMD_STATUS)
            if status & 0x3F > regs.CMD_FIFO_DEPTH:
                self.fault(f"CMD_STATUS level {status & 0x3F}")
        elif choice == 3:
            await self.axil.write_ok(regs.IRQ_STATUS, rng.getrandbits(7))
        else:
            ring = rng.randrange(4)
            value = rng.randrange(1, 5) | rng.choice((0, 1, 4)) << 16
            await self.axil.write_ok(regs.ring_reg(ring, regs.RING_COALESCE), value)
            self.coalesce[ring] = value
            seen = await self.axil.read(regs.ring_reg(ring, regs.RING_COALESCE))
            if seen != value:
                self.fault(f"ring {ring} RING_COALESCE reads 0x{seen:x} after 0x{value:x}")

    # One phase

    async def phase(self, index):
        rng = self.rng
        self.progress("phase %d", index)
        self.set_backpressure()
        self.irq_enable = 0
        self.coalesce = [1, 1, 1, 1]
        self.read_errors = [(FAILING_SOURCE + 0x100, FAILING_SOURCE + 0x108,
                             rng.choice((AxiResp.SLVERR, AxiResp.DECERR)))]
        await self.axil.write_ok(regs.ERR_STATUS, 0xFFFF_FFFF)
        await self.axil.write_ok(regs.IRQ_STATUS, 0x7F)
        hold_events = rng.random() < 0.5
        hold_dumps = rng.random() < 0.5
        disable = rng.choice((None, regs.RING_DUMP, regs.RING_ACQ))
        self.events.consume = not hold_events
        self.dumps.consume = not hold_dumps
        self.progress("events ring %s, dump ring %s, ring disabled in the burst: %s",
                      "held" if hold_events else "consumed", "held" if hold_dumps else "consumed",
                      disable)
        await self.start_ring_errors(disable)
        await self.axil.read(regs.EVENTS_LOST_COUNT)
        self.epoch_plans = []
        self.pps_plans = []
        self.time_horizon = await self.sample_count() + 100_000
        self.scoreboard.epochs = []
        self.pps_base = len(self.pps_edges)
        self.meas_base = len(self.rings[regs.RING_MEAS].records)

        # Push a burst without waiting for room, with register traffic between pushes
        self.event_base = len(self.events.records)
        self.phase_numbers = set()
        self.capture_drawn = any(j["capture"] for j in self.acq_pending)
        pushes = []
        refused = 0
        bound = 0
        unstaged = [c for c in CHANNELS + (104,) if c not in self.block.staged]
        hold_start = await self.sample_count()
        for k in range(COMMANDS_PER_PHASE):
            now = await self.sample_count()
            if unstaged:
                channel = unstaged.pop()
                code = CODE_31 if channel == 104 else rng.choice(LFSR_CODES)
                cmd, info = commands.chan_code(channel, code), {}
            else:
                cmd, info = self.draw(now)
            resp = await self.axil.push(cmd)
            if resp == AxiResp.OKAY:
                pushes.append(dict(number=self.next_number, cmd=cmd, info=info, t_push=now))
                self.phase_numbers.add(self.next_number)
                self.next_number = (self.next_number + 1) & 0xFFFF
                bound += self.command_cycles(cmd, info)
            elif resp == AxiResp.SLVERR:
                refused += 1
            else:
                self.fault(f"push of {cmd.name} answered {resp}")
            if rng.random() < 0.35:
                await self.register_traffic()
            if disable is not None and k == COMMANDS_PER_PHASE // 2:
                await self.disable_ring(disable)
        # With the events ring held the dispatcher stalls, so fill the command FIFO
        held_full = {}
        if hold_events:
            for _ in range(2 * regs.CMD_FIFO_DEPTH + 16):
                now = await self.sample_count()
                cmd = commands.Command(0xEE)
                resp = await self.axil.push(cmd)
                if resp == AxiResp.OKAY:
                    pushes.append(dict(number=self.next_number, cmd=cmd, info={}, t_push=now))
                    self.phase_numbers.add(self.next_number)
                    self.next_number = (self.next_number + 1) & 0xFFFF
                    bound += COMMAND_CYCLES
                elif resp == AxiResp.SLVERR:
                    refused += 1
                    if refused >= 2:
                        break
                else:
                    self.fault(f"push answered {resp}")
            held = [await self.axil.read(self.events.reg(offset))
                    for offset in (regs.RING_WRITE_INDEX, regs.RING_READ_INDEX)]
            status = await self.axil.read(regs.STATUS)
            self.progress("events ring held at write index %d, read index %d, STATUS 0x%x, "
                          "CMD_STATUS 0x%x", held[0], held[1], status,
                          await self.axil.read(regs.CMD_STATUS))
            if not refused:
                self.fault("the command FIFO never refused a push behind a held events ring")
            held_full[regs.RING_EVENT] = held[0] - held[1] >= 1 << self.events.size_log2
            if held_full[regs.RING_EVENT] and not status >> (8 + regs.RING_EVENT) & 1:
                self.fault(f"STATUS 0x{status:x} without the full bit of the held events ring")
        self.progress("%d commands pushed, %d refused with SLVERR", len(pushes), refused)
        self.overflow_total += refused
        self.traffic_end = int(self.dut.core_cycles.value)

        # Release the held rings late, then the FIFO must drain within the bound
        await ClockCycles(self.dut.core_clk, rng.randrange(200, 2000))
        if hold_dumps and disable != regs.RING_DUMP:
            for _ in range(DUMP_FILL_POLLS):
                written = await self.dumps.read_write_index()
                if written - self.dumps.read_index >= 1 << self.dumps.size_log2:
                    break
                await ClockCycles(self.dut.core_clk, 256)
            status = await self.axil.read(regs.STATUS)
            held_full[regs.RING_DUMP] = written - self.dumps.read_index >= 1 << self.dumps.size_log2
            self.progress("dump ring held at write index %d, read index %d", written,
                          self.dumps.read_index)
            if held_full[regs.RING_DUMP] and not status >> (8 + regs.RING_DUMP) & 1:
                self.fault(f"STATUS 0x{status:x} without the full bit of the held dump ring")
        hold_end = await self.sample_count()
        self.events.consume = True
        self.dumps.consume = True
        released = int(self.dut.core_cycles.value)
        bound += 2000
        await self.wait_drained(released, bound)
        t_idle = await self.sample_count()
        for push in pushes:
            push["t_idle"] = t_idle
        if disable is not None:
            await self.enable_ring(disable)
        await self.events.drain()
        self.check_outcomes(pushes)

        # Quiet commands whose effect on dumps depends on their dispatch time, and time-base
        # schedules placed so that their edges fall in the run
        for step in (self.quiet_time_commands, self.quiet_jobs, self.quiet_commands):
            quiet = await step()
            await self.events.drain()
            self.check_outcomes(quiet)

        # Let the channels and jobs run, stop the time base, then read everything back
        await self.wait_samples(RUN_SAMPLES)
        self.mem.clear_errors()
        stops = await self.stop_time_base()
        await self.settle_jobs()
        for ring in self.rings:
            await ring.drain()
        self.check_outcomes(stops)
        self.check_jobs(disable == regs.RING_ACQ)
        await self.check_registers(refused, disable)
        await self.check_dumps_accounted()
        self.check_job_events()
        await self.check_time_base()
        await self.check_measurements()
        await self.check_ring_events(held_full, hold_start, hold_end)
        foreign = {e.fields()["number"] for e in self.phase_events()
                   if e.event_type in (records.EV_CMD_REJECTED, records.EV_LATE_START,
                                       records.EV_CMD_DONE)} - self.phase_numbers
        if foreign:
            self.fault(f"dispatcher events for commands {sorted(foreign)}, never accepted")
        for ring in self.rings:
            if ring.errors:
                self.fault(f"ring {ring.ring}: " + "; ".join(ring.errors[:3]))
                ring.errors.clear()

        # The events ring's own coalescing timeout and disable, with the rest of the block quiet
        await self.check_coalescing_timeout()
        await self.disable_events_ring()

    async def wait_drained(self, released, bound):
        """Watchdog on the command FIFO: empty and the dispatcher idle within bound cycles."""
        while True:
            status = await self.axil.read(regs.CMD_STATUS)
            if status & 0x3F == 0 and (status >> 8) & 0xFF == 0:
                waited = int(self.dut.core_cycles.value) - released
                self.progress("command FIFO drained %d cycles after the rings were released "
                              "(bound %d)", waited, bound)
                return
            if int(self.dut.core_cycles.value) - released > bound:
                raise AssertionError(f"command FIFO not drained within {bound} cycles: CMD_STATUS "
                                     f"0x{status:08x}, STATUS 0x{await self.axil.read(regs.STATUS):08x}")
            await ClockCycles(self.dut.core_clk, 64)

    async def disable_ring(self, ring_number):
        ring = self.rings[ring_number]
        await self.axil.write_ok(ring.reg(regs.RING_CTRL), ring.size_log2 << 1)
        ring.enabled = False
        self.progress("ring %d disabled", ring_number)

    async def enable_ring(self, ring_number):
        ring = self.rings[ring_number]
        await ClockCycles(self.dut.core_clk, 200)
        await ring.drain()
        await ring.setup(ring.base, ring.size_log2, copy_offset=ring.copy_offset)
        ring.allow_seq_gaps = True
        self.progress("ring %d enabled again", ring_number)

    async def quiet_commands(self):
        """Stop or update a running channel with the dispatcher idle, so that the window of
        its dispatch is known to a few samples."""
        rng = self.rng
        quiet = []
        running = [c for c in CHANNELS if self.block.channels[c].active]
        for channel in rng.sample(running, min(len(running), 2)):
            before = await self.sample_count()
            if rng.random() < 0.3:
                cmd = commands.chan_stop(channel)
            else:
                boundary = self.next_boundary(channel, before + 4)
                if boundary - before < 24:
                    continue
                cmd = commands.chan_update(channel, code_rate=int(rng.uniform(0.25, 0.45) * 2**32),
                                           spacing=rng.randrange(16), dump_periods=rng.choice((1, 2)))
            await self.axil.push_ok(cmd)
            number = self.next_number
            self.next_number = (self.next_number + 1) & 0xFFFF
            await self.axil.wait_dispatcher_idle(timeout_cycles=20_000, poll=8)
            after = await self.sample_count()
            self.phase_numbers.add(number)
            quiet.append(dict(number=number, cmd=cmd, info=dict(kind="quiet"), t_push=before,
                              t_idle=after))
        return quiet

    async def settle_jobs(self, limit_cycles=40_000):
        """Wait for the event of every job that must end on its own."""
        start = int(self.dut.core_cycles.value)
        while True:
            await self.events.poll_once()
            waiting = self.unreported()
            if not waiting:
                return
            if int(self.dut.core_cycles.value) - start > limit_cycles:
                self.fault(f"jobs without their event {limit_cycles} cycles after the phase: "
                           f"{waiting[:4]}")
                return
            await ClockCycles(self.dut.core_clk, 256)

    def phase_events(self):
        return self.events.records[self.event_base:]

    def unreported(self):
        """Accepted jobs that must raise an event and have not yet."""
        events = self.phase_events()
        done = {r.fields()["job_id"] for r in events if r.event_type == records.EV_ACQ_DONE}
        bitsync = [r.channel for r in events if r.event_type == records.EV_BITSYNC]
        search = [r.channel for r in events if r.event_type == records.EV_SECONDARY]
        waiting = [("ACQ", j["job_id"]) for j in self.acq_pending
                   if not j["blocked"] and j["job_id"] not in done]
        for kind, jobs, seen in (("BITSYNC", self.bitsync_pending, bitsync),
                                 ("SECONDARY_SEARCH", self.search_pending, search)):
            left = list(seen)
            for job in jobs:
                if job["channel"] in left:
                    left.remove(job["channel"])
                else:
                    waiting.append((kind, job["channel"]))
        return waiting

    # Outcome of every command

    def variants(self, push, t_high):
        """Model states for the timing that the test cannot see: the dispatch sample, which
        acquisition jobs have ended and whether a secondary search still runs."""
        cmd = push["cmd"]
        op = cmd.opcode
        times = [push["t_push"], t_high] if op in (commands.OP_CHAN_START,
                                                   commands.OP_EPOCH) else [push["t_push"]]
        acq_sets = [self.acq_certain(), self.acq_possible()]
        if op not in (commands.OP_ACQ, commands.OP_CHAN_CODE, commands.OP_CODE_LOAD,
                      commands.OP_LEGENDRE_BUILD):
            acq_sets = acq_sets[1:]
        searches = [self.block.secondary_job]
        if op == commands.OP_SECONDARY_SEARCH and self.block.secondary_job is not None:
            searches.append(None)
        found = []
        for t in times:
            for jobs in acq_sets:
                for search in searches:
                    block = copy.deepcopy(self.block, {id(self.block.memory): self.block.memory})
                    block.acq_jobs = [(j["number"], j["fields"]) for j in jobs]
                    block.secondary_job = search
                    before = len(block.events)
                    block._execute(t, push["number"], cmd)
                    outcome = outcome_of(block.events[before:], push["number"])
                    if op == commands.OP_ACQ and outcome == ("accepted",):
                        waiting = len(jobs) - 1 if jobs is acq_sets[0] and jobs else len(jobs)
                        if waiting >= 8:
                            outcome = ("rejected", commands.REJ_QUEUE_FULL)
                    found.append((outcome, block, t))
        return found

    def acq_possible(self):
        return list(self.acq_pending)

    def acq_certain(self):
        jobs = self.acq_pending
        for k, job in enumerate(jobs):
            if job["capture"]:
                return jobs[k:]
        return []

    def check_outcomes(self, pushes):
        events = self.phase_events()
        by_number = {}
        for event in events:
            if event.event_type in (records.EV_CMD_REJECTED, records.EV_LATE_START,
                                    records.EV_CMD_DONE):
                by_number.setdefault(event.fields()["number"], []).append(event)
        order = [e.fields()["number"] for e in events if e.event_type == records.EV_CMD_REJECTED]
        if order != sorted(order):
            self.fault(f"CMD_REJECTED events out of command order: {order}")
        self.dispatch_windows(pushes, by_number)
        counts = {}
        summary = []
        for push in pushes:
            number, cmd = push["number"], push["cmd"]
            seen = by_number.get(number, [])
            if len(seen) > 1:
                self.fault(f"command {number} ({cmd.name}) raised {len(seen)} events")
            observed = outcome_of(seen, number)
            t_high = push["t_idle"]
            options = self.variants(push, t_high)
            allowed = sorted({o for o, _, _ in options})
            match = [(b, t) for o, b, t in options if o == observed]
            counts[observed[0]] = counts.get(observed[0], 0) + 1
            if not match:
                self.fault(f"command {number} {cmd.name} {commands.fields(cmd)}: {observed}, "
                           f"allowed {allowed}")
                continue
            summary.append(f"{number}:{cmd.name}:{observed[-1]}")
            if len(allowed) > 1:
                self.progress("command %d %s: %s, of %s", number, cmd.name, observed, allowed)
            for event in seen:
                if event.event_type == records.EV_CMD_REJECTED and \
                        not push["t_push"] <= event.sample_count <= t_high + 1:
                    self.fault(f"CMD_REJECTED of {number} at sample {event.sample_count}, "
                               f"outside {push['t_push']} to {t_high}")
                if event.event_type in (records.EV_CMD_REJECTED, records.EV_CMD_DONE) and \
                        event.fields()["opcode"] != cmd.opcode & 0xFF:
                    self.fault(f"event of {number} names opcode {event.fields()['opcode']:#x}")
            before = self.block
            self.block, t = match[0]
            self.commit(push, observed, before, t, seen)
            if observed[0] == "rejected":
                self.reject_total += 1
        self.progress("outcomes as the model: %s", counts)
        self.progress("%s", " ".join(summary))

    def dispatch_windows(self, pushes, by_number):
        """Narrow each command's dispatch to the samples between the events of its neighbours:
        the dispatcher raises an earlier command's rejection or completion before it takes the
        next one, and every event of a later command after it."""
        earlier = []
        latest = 0
        for push in pushes:
            earlier.append(latest)
            for event in by_number.get(push["number"], []):
                if event.event_type in (records.EV_CMD_REJECTED, records.EV_CMD_DONE):
                    latest = max(latest, event.sample_count)
        soonest = 1 << 64
        for push, low in reversed(list(zip(pushes, earlier))):
            push["window"] = (max(push["t_push"], low), min(push["t_idle"], soonest))
            for event in by_number.get(push["number"], []):
                soonest = min(soonest, event.sample_count)

    def commit(self, push, observed, before, t, seen):
        cmd = push["cmd"]
        f = commands.fields(cmd)
        op = cmd.opcode
        if op == commands.OP_EPOCH and observed[0] == "accepted":
            low, high = push["window"]
            self.epoch_plans.append(dict(first=f["first"], period=f["period"], low=low, high=high))
            self.scoreboard.epochs = sorted(self.epoch_options())
            return
        if op == commands.OP_PPS and observed[0] == "accepted":
            low, high = push["window"]
            self.pps_plans.append(dict(f, period=f["period"] or DEFAULT_PPS_PERIOD, low=low,
                                       high=high))
            return
        if observed[0] == "late":
            gen = seen[0].fields()["gen"]
            if gen != self.block.gen[f["ch"]]:
                self.fault(f"LATE_START of channel {f['ch']} with generation {gen}, "
                           f"model {self.block.gen[f['ch']]}")
            return
        if observed[0] not in ("accepted", "done"):
            return
        if op == commands.OP_CHAN_START:
            ch = f["ch"]
            self.scoreboard.start(ch, self.block.started_code[ch], f["start_count"],
                                  band=f["band"], chip=f["chip"], fraction=f["fraction"],
                                  code_rate=f["code_rate"], carrier_rate=f["carrier_rate"],
                                  carrier_phase=f["carrier_phase"], spacing=f["spacing"],
                                  dump_periods=f["dump_periods"], gen=self.block.gen[ch])
        elif op == commands.OP_CHAN_STOP and before.channels[f["ch"]].active:
            # Keep the earlier stop of a run retired by an update
            ch = f["ch"]
            low, high = push["window"]
            end = high + STOP_SLACK
            model = self.scoreboard.models[ch]
            if model.stop_count is None or model.stop_count > end:
                self.scoreboard.stop(ch, end)
            self.stop_windows.append((ch, self.block.gen[ch], low, end))
        elif op == commands.OP_CHAN_UPDATE:
            ch = f["ch"]
            low, high = push["window"]
            boundary = self.next_boundary(ch, low)
            if boundary > high + STOP_SLACK:
                self.scoreboard.update(ch, low, carrier_rate=f["carrier_rate"],
                                       code_rate=f["code_rate"],
                                       spacing=f["spacing"], dump_periods=f["dump_periods"])
            else:
                self.progress("update of channel %d too near its boundary; its run is retired", ch)
                self.retired_runs = True
                self.scoreboard.stop(ch, push["t_push"])
                self.stop_windows.append((ch, self.block.gen[ch], push["t_push"], 1 << 62))
        elif op == commands.OP_ACQ:
            info = push["info"]
            self.acq_pending.append(dict(number=push["number"], fields=f, job_id=f["job_id"],
                                         capture=info["capture"], blocked=False))
            self.mark_blocked()
        elif op == commands.OP_BITSYNC:
            self.bitsync_pending.append(dict(channel=f["ch"], gen=self.block.gen[f["ch"]],
                                             window=push["window"], fields=f))
        elif op == commands.OP_SECONDARY_SEARCH:
            job = self.block.secondary_job
            self.search_pending.append(dict(channel=f["ch"], gen=self.block.gen[f["ch"]],
                                            window=push["window"], fields=f,
                                            chips=None if job is None else job.chips))

    def mark_blocked(self):
        """Jobs from the first capture on wait behind it, so they never end on their own."""
        blocked = False
        for job in self.acq_pending:
            blocked = blocked or job["capture"]
            job["blocked"] = blocked

    # Job events

    def check_jobs(self, acq_ring_disabled):
        events = self.phase_events()
        engine = acq.AcqEngine()
        acq_records = {r.ring_seq: r for r in self.rings[regs.RING_ACQ].records}
        done = [r for r in events if r.event_type == records.EV_ACQ_DONE]
        expected = [j for j in self.acq_pending if not j["blocked"] or j.get("ended")]
        if [r.fields()["job_id"] for r in done] != [j["job_id"] for j in expected]:
            self.fault(f"ACQ_DONE for jobs {[r.fields()['job_id'] for r in done]}, expected "
                       f"{[j['job_id'] for j in expected]}")
        for event, job in zip(done, expected):
            f = job["fields"]
            status = acq.STATUS_FE_RESET if job.get("ended") else acq.STATUS_REJECTED
            if status == acq.STATUS_FE_RESET:
                want = engine.front_end_reset(f["job_id"], f["bins"], f["coh"], f["noncoh"],
                                              f["first_bin_hz"])
            else:
                want = engine.run(f["job_id"], f["band"], f["coh"], f["noncoh"], f["first_bin_hz"],
                                  f["step_hz"], f["bins"], None, f["chips_per_ms"])
            seq = event.fields()["acq_seq"]
            if event.fields()["status"] != status:
                self.fault(f"job {job['job_id']} ended with status {event.fields()['status']}, "
                           f"expected {status}")
            got = acq_records.get(seq)
            if got is None:
                if not acq_ring_disabled:
                    self.fault(f"acquisition record {seq} of job {job['job_id']} not in the ring")
                continue
            want.ring_seq = seq
            if got.encode() != want.encode():
                self.fault(f"acquisition record {seq}: {got}, model {want}")
        self.acq_pending = [j for j in self.acq_pending if j["blocked"] and not j.get("ended")]
        for job in self.acq_pending:
            job.pop("ended", None)

        # Bit syncs and searches: one event each, with an allowed status
        for event in events:
            if event.event_type == records.EV_BITSYNC and event.fields()["status"] not in (1, 2, 3):
                self.fault(f"BITSYNC event with status {event.fields()['status']}")
            if event.event_type == records.EV_SECONDARY and event.fields()["status"] not in (1, 3):
                self.fault(f"SECONDARY event with status {event.fields()['status']}")
        if self.unreported():
            self.fault(f"jobs without events: {self.unreported()[:4]}")
        surplus = len([r for r in events if r.event_type in (records.EV_BITSYNC,
                                                             records.EV_SECONDARY)]) \
            - len(self.bitsync_pending) - len(self.search_pending)
        if surplus > 0:
            self.fault(f"{surplus} BITSYNC or SECONDARY events more than accepted jobs")
        self.finished_jobs = self.bitsync_pending + self.search_pending
        self.bitsync_pending = []
        self.search_pending = []
        self.block.secondary_job = None

    def job_candidates(self, job):
        """A run's dumps that can be a job's first, for every dispatch sample in the job's
        window. The block model skips the first dump that closes after the dispatch and takes
        the next, so a job dispatched before the run's start sample skips the run's first dump."""
        sb = self.scoreboard
        model = next((m for m in sb.retired + list(sb.models.values())
                      if m.number == job["channel"] and m.gen == job["gen"]), None)
        if model is None:
            return None, []
        low, high = job["window"]
        dumps = model.dumps
        firsts = [k + 1 for k, d in enumerate(dumps) if d.boundary_count > low
                  and (k == 0 or dumps[k - 1].boundary_count <= high) and k + 1 < len(dumps)]
        return dumps, firsts

    def job_event_error(self, event, job):
        """Why a BITSYNC or SECONDARY event matches no first dump that its window allows."""
        seen = event.fields()
        f = job["fields"]
        dumps, firsts = self.job_candidates(job)
        if dumps is None:
            return None
        if event.event_type == records.EV_BITSYNC and seen["status"] == bsync.ABORTED:
            return None if seen["edge"] == 0 and event.words23 == 0 else "aborted with an edge"
        if event.event_type == records.EV_SECONDARY and seen["status"] == bsync.ABORTED:
            return None if not seen["applied"] else "aborted and applied"
        wants = []
        for first in firsts:
            prompts = [int(d.sums[2][0]) for d in dumps[first:]]
            if event.event_type == records.EV_BITSYNC:
                result = bsync.bitsync(prompts, f["tint_ms"], f["periods_per_bit"], f["margin"],
                                       f["min_sums"], f["max_sums"])
                want = records.bitsync_event(job["channel"], result.status, result.edge,
                                             dumps[first].seq, result.bits)
            else:
                if len(prompts) < f["periods"]:
                    continue
                phase, magnitude = bsync.secondary_search(prompts[:f["periods"]], job["chips"])
                want = records.secondary_event(job["channel"], phase, bool(f["apply"]), magnitude,
                                               dumps[first + f["periods"] - 1].boundary_count)
            if want.key() == event.key():
                return None
            want = want.fields()
            keys = [key for key in want if key != "signs"]
            wants.append({key: want[key] for key in keys})
        return (f"seen {dict((k, v) for k, v in seen.items() if k != 'signs')}, model {wants}, "
                f"window {job['window']}, dumps (seq, start, short) "
                f"{[(d.seq, d.start_count, d.short) for d in dumps[:4]]}")

    def check_job_events(self):
        """Contents of every BITSYNC and SECONDARY event against the model's result on the
        channel model's dumps. Run the channel models past the events first."""
        events = [e for e in self.phase_events()
                  if e.event_type in (records.EV_BITSYNC, records.EV_SECONDARY)]
        checked = 0
        for event_type in (records.EV_BITSYNC, records.EV_SECONDARY):
            jobs = [j for j in self.finished_jobs if ("chips" in j) == (event_type ==
                                                                      records.EV_SECONDARY)]
            for channel in sorted({j["channel"] for j in jobs}):
                got = [e for e in events if e.event_type == event_type and e.channel == channel]
                for event, job in zip(got, [j for j in jobs if j["channel"] == channel]):
                    error = self.job_event_error(event, job)
                    if error:
                        self.fault(f"channel {channel} {event.name}: {error}")
                    checked += 1
        self.progress("%d BITSYNC and SECONDARY events against the model", checked)

    # Registers and interrupts

    async def check_registers(self, refused, disable):
        late = any(r.event_type == records.EV_LATE_START for r in self.phase_events())
        rejected = sum(1 for r in self.phase_events() if r.event_type == records.EV_CMD_REJECTED)
        overflow = await self.axil.read(regs.CMD_OVERFLOW_COUNT)
        rejects = await self.axil.read(regs.CMD_REJECT_COUNT)
        err = await self.axil.read(regs.ERR_STATUS)
        status = await self.axil.read(regs.CMD_STATUS)
        if overflow != refused:
            self.fault(f"CMD_OVERFLOW_COUNT {overflow} after {refused} refused pushes")
        if rejects != rejected:
            self.fault(f"CMD_REJECT_COUNT {rejects} after {rejected} CMD_REJECTED events")
        for bit, want in ((regs.ERR_CMD_OVERFLOW, refused > 0), (regs.ERR_CMD_REJECTED, rejected > 0),
                          (regs.ERR_LATE_START, late)):
            if bool(err >> bit & 1) != want:
                self.fault(f"ERR_STATUS 0x{err:x}: bit {bit} should be {int(want)}")
        if status != self.next_number << 16:
            self.fault(f"CMD_STATUS 0x{status:08x} with the dispatcher idle, next command "
                       f"{self.next_number}")
        if disable is not None:
            disabled = [r for r in self.phase_events() if r.event_type == EV_RING_DISABLED]
            if [r.word1 & 3 for r in disabled] != [disable]:
                self.fault(f"RING_DISABLED events {[hex(r.word1) for r in disabled]} after "
                           f"disabling ring {disable}")

        # Set the events ring's interrupt bit with new records
        threshold = self.coalesce[regs.RING_EVENT] & 0xFFFF or 1
        await self.axil.write_ok(regs.IRQ_STATUS, 1 << regs.RING_EVENT)
        for _ in range(threshold):
            await self.axil.push_ok(commands.Command(0xEE))
            self.phase_numbers.add(self.next_number)
            self.next_number = (self.next_number + 1) & 0xFFFF
        await self.axil.wait_dispatcher_idle(timeout_cycles=20_000, poll=16)
        await ClockCycles(self.dut.core_clk, 300)
        irq_status = await self.axil.read(regs.IRQ_STATUS)
        irq_enable = await self.axil.read(regs.IRQ_ENABLE)
        await self.axil.read(regs.CMD_REJECT_COUNT)
        if not irq_status >> regs.RING_EVENT & 1:
            self.fault(f"IRQ_STATUS 0x{irq_status:x} without the events ring bit after "
                       f"{threshold} records at a threshold of {threshold}")
        if bool(irq_status >> regs.IRQ_ERROR & 1) != bool(await self.axil.read(regs.ERR_STATUS)):
            self.fault(f"IRQ_STATUS 0x{irq_status:x} error bit against ERR_STATUS")
        if int(self.dut.irq.value) != bool(irq_status & irq_enable):
            self.fault(f"irq_o {int(self.dut.irq.value)} with IRQ_STATUS 0x{irq_status:x} and "
                       f"IRQ_ENABLE 0x{irq_enable:x}")
        await self.events.drain()

    # Dumps against the model, and every missing one counted

    def excused(self, channel, gen, boundary):
        return any(c == channel and g == gen and low <= boundary < high
                   for c, g, low, high in self.stop_windows)

    async def check_dumps_accounted(self, final=False):
        now = await self.sample_count()
        upto = now - FLIGHT_SAMPLES
        sb = self.scoreboard
        sb.advance(now + 1)
        compared = 0
        flight = 0
        excused = 0
        for model in sb.retired + list(sb.models.values()):
            number, gen = model.number, model.gen
            seen = {r.seq: r for r in sb.dumps[(number, gen)]}
            expected = {d.seq: d for d in model.dumps}
            for seq, dump in expected.items():
                key = (number, gen, seq)
                if seq in seen:
                    sb._compare_dump(number, dump, seen[seq])
                    compared += 1
                elif key in self.accounted:
                    continue
                elif self.excused(number, gen, dump.boundary_count):
                    excused += 1
                elif dump.boundary_count < upto:
                    self.accounted.add(key)
                else:
                    flight += 1
            for seq in set(seen) - set(expected):
                if not self.excused(number, gen, seen[seq].boundary_count):
                    self.fault(f"channel {number} dump {seq} of generation {gen} that the model "
                               "never closed")
        if sb.errors:
            self.fault("; ".join(sb.errors[:4]))
            sb.errors.clear()

        # Lost copies, slice losses and disabled-ring drops must count every missing dump
        counted = 0
        for channel in CHANNELS:
            loss = await self.axil.read(regs.chan_loss(channel))
            counted += (loss & 0xFFFF) + (loss >> 16)
        counted += await self.axil.read(regs.ring_drop_count(regs.RING_DUMP))
        counted += len(self.dumps.unwritten) - self.dump_failures_counted
        self.dump_failures_counted = len(self.dumps.unwritten)
        self.lost_counted += counted
        missing = len(self.accounted)
        self.progress("%d dumps bit-exact, %d missing, %d counted lost or dropped, %d in flight, "
                      "%d in stop windows", compared, missing, self.lost_counted, flight, excused)
        # A dump in a stop's window may be lost or discarded, and either is allowed
        # A retired run's later dumps are in no model, so its losses leave only the lower bound
        ceiling = None if self.retired_runs else missing + flight + excused
        if missing > self.lost_counted or ceiling is not None and self.lost_counted > ceiling:
            self.fault(f"{missing} dumps missing (and {flight} in flight) but {self.lost_counted} "
                       "counted as lost or dropped")

    # Time base: epochs, measurements and PPS against the schedules that were accepted

    def epoch_options(self, until=None):
        """Epoch samples of the phase's schedules, each with its (number, certain) options. A
        schedule that a later one replaces marks its epochs up to the replacement's dispatch, so
        those in the replacement's window may or may not come (interface specification, EPOCH)."""
        until = self.time_horizon if until is None else until
        options = {}
        for index, plan in enumerate(self.epoch_plans):
            if not plan["period"]:
                continue
            after = self.epoch_plans[index + 1] if index + 1 < len(self.epoch_plans) else None
            sample, number = plan["first"], 0
            while sample < until:
                if after is not None and sample > after["high"] + 1:
                    break
                certain = after is None or sample < after["low"]
                options.setdefault(sample, []).append((number & 0xFFFF, certain))
                sample += plan["period"]
                number += 1
        return options

    def pps_options(self, until):
        """PPS pulses of the phase's schedules as (sample, phase, width, certain, full width)."""
        pulses = []
        for index, plan in enumerate(self.pps_plans):
            if plan["stop"]:
                continue
            after = self.pps_plans[index + 1] if index + 1 < len(self.pps_plans) else None
            for sample in range(plan["first"], until, plan["period"]):
                if after is not None and sample > after["high"] + 1:
                    break
                certain = after is None or sample < after["low"]
                whole = after is None or sample + plan["width"] < after["low"]
                pulses.append((sample, plan["phase"], plan["width"], certain, whole))
        return pulses

    async def watch_pps(self, name, kind):
        signal = getattr(self.dut, name)
        while True:
            await signal.value_change
            self.pps_edges.append((int(signal.value), kind))

    async def quiet_push(self, cmd):
        """Push one command with the dispatcher idle and wait until it has run."""
        before = await self.sample_count()
        await self.axil.push_ok(cmd)
        number = self.next_number
        self.next_number = (self.next_number + 1) & 0xFFFF
        self.phase_numbers.add(number)
        await self.axil.wait_dispatcher_idle(timeout_cycles=20_000, poll=8)
        after = await self.sample_count()
        return dict(number=number, cmd=cmd, info=dict(kind="quiet"), t_push=before, t_idle=after)

    async def quiet_time_commands(self):
        """An epoch and a PPS schedule a few samples ahead, so that their edges meet the quiet
        stops and updates and fall all through the run."""
        rng = self.rng
        first = await self.sample_count() + QUIET_TIME_LEAD
        pushes = [await self.quiet_push(commands.epoch(rng.choice((29, 53, 97)), first))]
        first = await self.sample_count() + QUIET_TIME_LEAD + rng.randrange(40)
        pushes.append(await self.quiet_push(commands.pps(
            first, phase=rng.randrange(13), period=rng.choice((0, 47, 113)),
            width=rng.randrange(1, 40))))
        return pushes

    async def quiet_jobs(self):
        """A short bit sync and a secondary search on running channels, whose first dumps the
        narrow dispatch window fixes."""
        rng = self.rng
        running = [c for c in CHANNELS if self.block.channels[c].active]
        if not running:
            return []
        sums = rng.choice((1, 2))
        pushes = [await self.quiet_push(commands.bitsync(
            rng.choice(running), tint_ms=1, periods_per_bit=rng.choice((2, 5, 20)), margin=0.0,
            min_sums=sums, max_sums=sums))]
        if rng.random() < 0.5:
            pushes.append(await self.quiet_push(commands.secondary_search(rng.choice(running),
                                                                          rng.choice((1, 2)))))
        return pushes

    async def stop_time_base(self):
        return [await self.quiet_push(commands.epoch(0, 0)),
                await self.quiet_push(commands.pps_stop())]

    async def check_time_base(self):
        now = await self.sample_count()
        options = self.epoch_options()
        seen = [(e.sample_count, e.word1 & 0xFFFF) for e in self.phase_events()
                if e.event_type == records.EV_EPOCH]
        counts = [count for count, _ in seen]
        if len(set(counts)) != len(counts):
            self.fault(f"EPOCH events repeat a sample: {counts}")
        for count, number in seen:
            if number not in [n for n, _ in options.get(count, [])]:
                self.fault(f"EPOCH event {number} at sample {count}, schedules give "
                           f"{options.get(count)}")
        marked = {c for c, choices in options.items() if any(sure for _, sure in choices)}
        self.missing_epochs = len(marked - set(counts))
        if counts:
            latched = await self.axil.read64(regs.EPOCH_COUNT_LO)
            if latched != max(counts):
                self.fault(f"EPOCH_COUNT {latched} after the last epoch at {max(counts)}")

        # PPS edges to the core cycle from the slot start of their sample
        delay = frontend.slot_start_edges(self.harness.phase_ps)
        expected = {}
        for sample, phase, width, certain, whole in self.pps_options(now):
            cycle = self.harness.fe_edge_cycle(self.harness.sample_edge(sample)) + delay + phase + 1
            expected[cycle] = (sample, width, certain, whole)
        edges = sorted(self.pps_edges[self.pps_base:])
        rises = [c for c, kind in edges if kind == "rise"]
        falls = [c for c, kind in edges if kind == "fall"]
        for rise in rises:
            pulse = expected.get(rise)
            if pulse is None:
                self.fault(f"PPS rose at core cycle {rise}, which no schedule places")
                continue
            sample, width, _, whole = pulse
            fall = next((c for c in falls if c > rise), None)
            high = None if fall is None else fall - rise
            full = width * regs.FE_RATIO
            if high is None or high > full or whole and high != full:
                self.fault(f"PPS pulse of sample {sample} high for {high} cycles, width {width}")
        missed = [p[0] for c, p in expected.items() if p[2] and c not in rises]
        if missed:
            self.fault(f"PPS pulses of samples {missed[:4]} never rose")
        if int(self.dut.pps.value):
            self.fault("pps_o high after the stop")
        if any(rise > self.traffic_end for rise in rises):
            status = await self.axil.read(regs.IRQ_STATUS)
            if not status >> regs.IRQ_PPS & 1:
                self.fault(f"IRQ_STATUS 0x{status:x} without the PPS bit after an edge")
        self.progress("%d epochs and %d PPS pulses as the schedules give (%d and %d certain), "
                      "%d epoch events missing", len(seen), len(rises), len(marked),
                      sum(1 for p in expected.values() if p[2]), self.missing_epochs)

    # The model can have run past a stop's last sample before the stop was known, so the
    # window's end is included
    def stopped_between(self, channel, gen, sample):
        return [high for c, g, low, high in self.stop_windows
                if c == channel and g == gen and low <= sample <= high]

    async def check_measurements(self):
        """Every measurement record against the channel models at the schedules' epochs. One
        in a stop's window may be missing, and a retired run's are not compared."""
        meas = self.rings[regs.RING_MEAS]
        seen = meas.records[self.meas_base:]
        options = self.epoch_options()
        pool = []
        required = 0
        sb = self.scoreboard
        for model in sb.retired + list(sb.models.values()):
            for m in model.measurements:
                choices = options.get(m.count)
                if not choices:
                    continue
                stopping = self.stopped_between(model.number, model.gen, m.count)
                for number, certain in choices:
                    m.epoch_number = number
                    key = records.MeasRecord.from_measurement(m).key()
                    need = certain and len(choices) == 1 and not stopping
                    pool.append([key, need, m.count])
                    required += need
        unmatched = []
        for record in seen:
            match = next((entry for entry in pool if entry[0] == record.key()), None)
            if match is not None:
                pool.remove(match)
            elif not any(high >= 1 << 62 for c, g, _, high in self.stop_windows
                         if c == record.channel and g == record.gen):
                unmatched.append(record.key())
        if unmatched:
            self.fault(f"{len(unmatched)} measurement records unlike the model, first "
                       f"{unmatched[0]}")
        missing = [(key[:3], count) for key, need, count in pool if need]
        lost = await self.axil.read(regs.MEAS_LOST_COUNT)
        failed = len(meas.unwritten) - self.unwritten_base[regs.RING_MEAS]
        if len(missing) > lost + failed:
            self.fault(f"{len(missing)} measurements missing with {lost} lost and {failed} failed "
                       f"ring writes: (channel, generation, number) and sample {missing[:4]}")
            for (channel, gen, number), count in missing[:4]:
                model = next(m for m in sb.retired + list(sb.models.values())
                             if m.number == channel and m.gen == gen)
                self.progress("channel %d generation %d started at %d, stop windows %s, "
                              "numbers seen %s", channel, gen, model.start_count,
                              [w for w in self.stop_windows if w[0] == channel],
                              [r.epoch_number for r in seen if r.channel == channel])
        self.progress("%d measurement records as the model, %d required, %d missing", len(seen),
                      required, len(missing))

    # Ring full, ring write errors, coalescing timeout and the events ring disabled

    async def start_ring_errors(self, disable):
        """Fail the header beat of one slot of the dump or measurement ring for the phase."""
        rng = self.rng
        self.fail_base = [await self.axil.read(ring.reg(regs.RING_FAIL_COUNT))
                          for ring in self.rings]
        self.unwritten_base = [len(ring.unwritten) for ring in self.rings]
        ring_number = rng.choice(ERROR_RINGS)
        if ring_number == disable:
            ring_number = regs.RING_MEAS
        self.error_resp = rng.choice((AxiResp.SLVERR, AxiResp.DECERR))
        ring = self.rings[ring_number]
        slot = (await ring.read_write_index() + rng.randrange(1, 4)) % (1 << ring.size_log2)
        self.mem.error_region(ring.slot_address(slot), ring.slot_address(slot) + 8,
                              self.error_resp)
        self.progress("ring %d slot %d answers %s", ring_number, slot, self.error_resp.name)

    async def check_ring_events(self, held_full, hold_start, hold_end):
        events = self.phase_events()
        for ring_number, full in held_full.items():
            raised = [e.sample_count for e in events if e.event_type == records.EV_RING_FULL
                      and e.fields()["ring"] == ring_number
                      and hold_start <= e.sample_count <= hold_end]
            if len(raised) > 1 or full and not raised:
                self.fault(f"RING_FULL events of held ring {ring_number} at {raised}, seen full "
                           f"{full}")
            self.progress("held ring %d seen full %s, RING_FULL raised at samples %s",
                          ring_number, full, raised)

        # Every unwritten record is a counted failure, and each one's RING_ERROR is delivered
        # or counted as a lost event
        lost_events = await self.axil.read(regs.EVENTS_LOST_COUNT)
        err = await self.axil.read(regs.ERR_STATUS)
        unreported = 0
        for ring in self.rings:
            r = ring.ring
            failed = ring.unwritten[self.unwritten_base[r]:]
            fails = await self.axil.read(ring.reg(regs.RING_FAIL_COUNT)) - self.fail_base[r]
            if fails != len(failed):
                self.fault(f"ring {r}: RING_FAIL_COUNT grew by {fails}, {len(failed)} records "
                           "unwritten")
            if failed:
                last = await self.axil.read(ring.reg(regs.RING_LAST_FAIL))
                if last != failed[-1]:
                    self.fault(f"ring {r}: RING_LAST_FAIL {last}, last unwritten {failed[-1]}")
            if bool(err >> (regs.ERR_RING_WRITE + r) & 1) != bool(failed):
                self.fault(f"ERR_STATUS 0x{err:x} with {len(failed)} failures of ring {r}")
            reported = [e.fields() for e in events if e.event_type == records.EV_RING_ERROR
                        and e.fields()["ring"] == r]
            indexes = [f["index"] for f in reported]
            if r == regs.RING_EVENT:
                if reported:
                    self.fault(f"RING_ERROR events for the events ring: {indexes}")
                continue
            if len(set(indexes)) != len(indexes) or not set(indexes) <= set(failed):
                self.fault(f"ring {r}: RING_ERROR for records {indexes}, unwritten {failed}")
            want = self.error_resp == AxiResp.DECERR
            if any(f["decerr"] != want for f in reported):
                self.fault(f"ring {r}: RING_ERROR flags {reported} for {self.error_resp.name}")
            unreported += len(failed) - len(set(indexes) & set(failed))
            if failed:
                self.progress("ring %d: records %s unwritten, counted and reported %s", r,
                              failed, indexes)
        if unreported + self.missing_epochs > lost_events:
            self.fault(f"{unreported} RING_ERROR and {self.missing_epochs} EPOCH events missing, "
                       f"EVENTS_LOST_COUNT {lost_events}")

    async def check_coalescing_timeout(self):
        """The events ring's bit set by its timeout alone, with a threshold it never reaches."""
        units = self.rng.choice((1, 2, 4))
        ring = self.events
        await self.axil.write_ok(ring.reg(regs.RING_COALESCE), 1)
        await self.quiet_push(commands.Command(0xEE))
        await self.events.drain()
        await self.axil.write_ok(ring.reg(regs.RING_COALESCE), units << 16 | 0xFFFF)
        await self.axil.write_ok(regs.IRQ_STATUS, 1 << regs.RING_EVENT)
        index = await ring.read_write_index()
        await self.axil.push_ok(commands.Command(0xEE))
        self.phase_numbers.add(self.next_number)
        self.next_number = (self.next_number + 1) & 0xFFFF
        pushed = int(self.dut.core_cycles.value)
        while await ring.read_write_index() == index:
            if int(self.dut.core_cycles.value) - pushed > 20_000:
                self.fault("the rejection for the coalescing timeout was never published")
                return
            await ClockCycles(self.dut.core_clk, 8)
        published = int(self.dut.core_cycles.value)
        limit = units * 256 + TIMEOUT_LATE
        while not await self.axil.read(regs.IRQ_STATUS) >> regs.RING_EVENT & 1:
            if int(self.dut.core_cycles.value) - published > limit:
                break
            await ClockCycles(self.dut.core_clk, 8)
        waited = int(self.dut.core_cycles.value) - published
        if not units * 256 - TIMEOUT_EARLY <= waited <= limit:
            self.fault(f"events ring bit set {waited} cycles after its record, timeout "
                       f"{units * 256}")
        self.progress("coalescing timeout of %d cycles set the bit after %d", units * 256, waited)
        await self.axil.write_ok(ring.reg(regs.RING_COALESCE), 1)
        self.coalesce[regs.RING_EVENT] = 1
        await self.events.drain()

    async def disable_events_ring(self):
        """Disable the events ring while rejected commands raise events: they are dropped and
        counted, the ring raises no event of its own, and it starts again from index 0."""
        ring = self.events
        await ring.drain()
        dropped = await self.axil.read(regs.ring_drop_count(regs.RING_EVENT))
        if dropped:
            self.fault(f"events ring RING_DROP_COUNT {dropped} before its disable")
        kept = await ring.read_write_index()
        await self.axil.write_ok(ring.reg(regs.RING_CTRL), ring.size_log2 << 1)
        ring.enabled = False
        await self.axil.write_ok(regs.IRQ_STATUS, 1 << regs.RING_EVENT)
        await self.axil.read(regs.CMD_REJECT_COUNT)
        count = self.rng.randrange(1, 6)
        for _ in range(count):
            await self.quiet_push(commands.Command(0xEE))
        checks = ((regs.ring_drop_count(regs.RING_EVENT), count), (regs.CMD_REJECT_COUNT, count),
                  (ring.reg(regs.RING_WRITE_INDEX), kept))
        for address, want in checks:
            seen = await self.axil.read(address)
            if seen != want:
                self.fault(f"0x{address:03x} reads {seen} with the events ring disabled, "
                           f"expected {want}")
        status = await self.axil.read(regs.STATUS)
        irq_status = await self.axil.read(regs.IRQ_STATUS)
        if status >> (8 + regs.RING_EVENT) & 1 or irq_status >> regs.RING_EVENT & 1:
            self.fault(f"STATUS 0x{status:x}, IRQ_STATUS 0x{irq_status:x} with the events ring "
                       "disabled")

        # Enable again: the next event is record 0 and names the next command
        await ring.setup(ring.base, ring.size_log2)
        self.event_base = 0
        number = self.next_number
        await self.quiet_push(commands.Command(0xEE))
        await ring.drain()
        got = [(r.ring_seq, r.event_type, r.fields().get("number")) for r in ring.records]
        if got != [(0, records.EV_CMD_REJECTED, number)]:
            self.fault(f"events after enabling the ring again: {got}, expected the rejection "
                       f"of command {number} as record 0")
        rejects = await self.axil.read(regs.CMD_REJECT_COUNT)
        if rejects != 1:
            self.fault(f"CMD_REJECT_COUNT {rejects} after one rejection with the ring enabled")
        self.progress("events ring disabled for %d rejections, dropped and counted", count)

    # Resets between phases

    async def watch_reset_ports(self, flags):
        """No AXI4-Lite handshake and no AXI4 request in core reset or the quiet cycles after."""
        dut = self.dut
        after = None
        while True:
            await RisingEdge(dut.core_clk)
            if not int(dut.core_rst_n.value):
                after = 0
            elif after is not None:
                after += 1
            if after is None or after > QUIET_AFTER_RELEASE:
                continue
            for name in ("aw", "w", "ar"):
                if int(getattr(dut, f"s_axil_{name}valid").value) and \
                        int(getattr(dut, f"s_axil_{name}ready").value):
                    flags.append(f"AXI4-Lite {name} handshake {after} cycles after the reset")
            if int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value) or \
                    int(dut.m_axi_arvalid.value):
                flags.append(f"AXI4 request {after} cycles after the reset asserted or released")

    async def core_reset_in_traffic(self):
        """Reset the core with commands queued, dumps in flight and memory stalling."""
        rng = self.rng
        self.progress("core reset in traffic")
        for _ in range(rng.randrange(2, 8)):
            cmd, _ = self.draw(await self.sample_count())
            await self.axil.push(cmd)
        await ClockCycles(self.dut.core_clk, rng.randrange(0, 400))
        flags = []
        watch = cocotb.start_soon(self.watch_reset_ports(flags))
        for ring in self.rings:
            ring.enabled = False
        self.dut.player_enable.value = 0
        release, accept, value = await self.env.reset.first_access_after_core_reset(
            self.axil, regs.CMD_STATUS, hold_cycles=rng.randrange(2, 20))
        await ClockCycles(self.dut.core_clk, 8)
        watch.cancel()
        if flags:
            self.fault("; ".join(flags[:3]))
        if accept - release != QUIET_AFTER_RELEASE + 1:
            self.fault(f"first access after the core reset accepted at edge {accept - release}")
        if value != 0:
            self.fault(f"CMD_STATUS 0x{value:x} after the core reset")
        for address, expected in ((regs.STATUS, None), (regs.ERR_STATUS, 0), (regs.IRQ_STATUS, 0),
                                  (regs.CMD_REJECT_COUNT, 0), (regs.CMD_OVERFLOW_COUNT, 0),
                                  (regs.ring_reg(0, regs.RING_WRITE_INDEX), 0),
                                  (regs.ring_reg(3, regs.RING_CTRL), 0)):
            seen = await self.axil.read(address)
            if expected is not None and seen != expected:
                self.fault(f"0x{address:03x} reads 0x{seen:x} after the core reset")

        # Start again from sample 0 with a fresh model
        self.mem.write(SECONDARY_SOURCE, self.mem.read(SECONDARY_SOURCE, 0x400))
        self.harness.clear_segments()
        await self.calibrate(base=0)
        self.scoreboard.build_phase()
        self.scoreboard.harness = self.harness
        await self.setup_rings()
        for ring in self.rings:
            ring.allow_seq_gaps = True
        self.new_model()

    async def front_end_reset(self):
        """Reset the front end alone with a time mark in it: captures end with status 2 and the
        mark is ignored."""
        self.progress("front-end reset")
        await self.events.drain()
        self.event_base = len(self.events.records)
        for job in self.acq_pending:
            if job is self.first_capture():
                job["ended"] = True
                job["capture"] = False
        self.mark_blocked()

        async def during():
            await self.harness.pulse_time_mark(width_cycles=4)
            status = await self.axil.read(regs.STATUS)
            if status & 1:
                self.fault(f"STATUS 0x{status:x} shows samples flowing in front-end reset")

        frozen = await self.fe_reset_and_recalibrate(hold_cycles=self.rng.randrange(2, 8),
                                                     during=during)
        await self.settle_jobs()
        await self.events.drain()
        for ring in self.rings:
            await ring.drain()
        events = self.phase_events()
        cuts = [r.word1 for r in events if r.event_type == records.EV_SAMPLE_DISCONTINUITY]
        marks = [r for r in events if r.event_type == records.EV_TIME_MARK]
        if cuts != [1]:
            self.fault(f"SAMPLE_DISCONTINUITY words {cuts} after a front-end reset at {frozen}")
        if marks:
            self.fault(f"TIME_MARK event for a mark in front-end reset: {marks[0]}")
        self.check_jobs(False)

    def first_capture(self):
        return next((j for j in self.acq_pending if j["capture"]), None)
