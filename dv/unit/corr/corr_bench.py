# Correlator unit test bench

import random
import sys
from collections import deque
from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel.channel import Channel  # noqa: E402
from azmodel.errors import ERR_DUMP_LOST, next_status  # noqa: E402

SLOT = 13
OP_START, OP_STOP, OP_UPDATE = 0, 1, 2
EV_LATE_START = 0x11
EV_DUMP_LOST = 0x21
LOSS_DUMP, LOSS_MEAS, LOSS_MEAS_OVERFLOW = 0, 2, 3
M32 = (1 << 32) - 1

# Core cycles from the start of a boundary's slot to the report of its dump's loss, at most
LOSS_REPORT_CYCLES = 124


class Layout:
    """Packed struct layout, fields listed from the most significant down."""

    def __init__(self, *fields):
        self.fields = []
        pos = sum(width for _, width in fields)
        self.width = pos
        for name, width in fields:
            pos -= width
            self.fields.append((name, pos, width))

    def pack(self, **values):
        word = 0
        for name, pos, width in self.fields:
            word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << pos
        return word

    def unpack(self, word):
        return {name: (word >> pos) & ((1 << width) - 1) for name, pos, width in self.fields}


TOKEN = Layout(("present", 1), ("gap", 1), ("epoch", 1), ("sample2", 8), ("sample1", 8),
               ("sample0", 8), ("count", 64))
CMD = Layout(("op", 2), ("channel", 7), ("gen", 4), ("tag", 8), ("set_carrier", 1), ("set_code", 1),
             ("set_spacing", 1), ("set_periods", 1), ("set_sec", 1), ("set_loop", 1), ("band", 2),
             ("loop_enable", 1), ("spacing", 4), ("dump_periods", 8), ("boc", 2), ("sec_enable", 1),
             ("sec_slot", 2), ("sec_length_m1", 11), ("sec_index", 11), ("length", 17),
             ("start_chip", 17), ("carrier_rate", 32), ("code_rate", 32), ("code_fraction", 32),
             ("carrier_phase", 32), ("start_count", 64))
RATE = Layout(("channel", 7), ("gen", 4), ("carrier_rate", 32), ("code_rate", 32))
PHASE = Layout(("channel", 7), ("gen", 4), ("sec_index", 11))
REFILL_REQ = Layout(("channel", 7), ("gen", 4), ("half", 1))
REFILL_RSP = Layout(("channel", 7), ("gen", 4), ("half", 1), ("chips", 32))
SEC_REQ = Layout(("channel", 7), ("slot", 2), ("index", 11))
SEC_RSP = Layout(("channel", 7), ("index", 11), ("chip", 1))
DUMP = Layout(("channel", 7), ("gen", 4), ("seq", 16), ("tag", 8), ("periods", 8), ("short", 1),
              ("long", 1), ("lost_before", 1), ("boundary_count", 64), ("sums", 280))
MEAS = Layout(("channel", 7), ("gen", 4), ("epoch_number", 16), ("period_count", 15), ("chip", 17),
              ("code_fraction", 32), ("carrier_phase", 32), ("carrier_cycles", 32),
              ("carrier_rate", 32), ("code_rate", 32))
LOSS = Layout(("count", 3), ("kind", 2), ("channel", 7), ("gen", 4))
EVENT = Layout(("event_type", 8), ("channel", 7), ("word1", 32), ("words23", 64))
STATUS = Layout(("active", 1), ("gen", 4), ("tag", 8))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def dump_sums(word):
    sums = []
    for t in range(5):
        pair = (word >> (56 * t)) & ((1 << 56) - 1)
        sums.append((signed(pair >> 28, 28), signed(pair, 28)))
    return sums


class Run:
    """One run of a channel from CHAN_START to CHAN_STOP, as the model replays it."""

    def __init__(self, start):
        self.start = start
        self.events = []
        self.stop = None


class Bench:
    def __init__(self, dut, seed, total, slices=2, contexts=2, bands=3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = slices * contexts
        self.contexts = contexts
        self.total = total
        gen = np.random.default_rng(seed)
        self.i = gen.integers(-8, 8, size=(bands, total))
        self.q = gen.integers(-8, 8, size=(bands, total))
        self.count = 0
        self.cycle = 0
        self.actions = {}
        self.cycle_actions = {}
        self.epochs = []
        self.cmd_queue = deque()
        self.cmd_current = None
        self.cmd_number = 0
        self.rate_queue = deque()
        self.rate_current = None
        self.phase_queue = deque()
        self.phase_current = None
        self.gen = [0] * 128
        self.streams = {}
        self.refill_queue = deque()
        self.refill_due = 0
        self.sec_queue = deque()
        self.sec_due = 0
        self.secondary = {}
        self.refill_latency = lambda request: self.rng.randint(2, 40)
        self.ready = {"loop": 0.8, "bsync": 0.8, "ring": 0.6, "meas": 0.7, "refill": 0.6,
                      "sec": 0.7}
        self.hold = {}
        self.branch = {"loop": [], "bsync": [], "ring": []}
        self.meas = []
        self.losses = []
        self.loss_cycles = []
        self.events = []
        self.err_status = 0
        self.err_clears = set()
        self.clear_on_loss = 0
        self.clears_met = 0
        self.rises = []
        self.longest_report_wait = 0
        self.slot_count = 0
        self.late_pulses = 0
        self.start_ready = True
        self.runs = {}
        self.refills = 0
        self.stale_refills = 0
        self.stale_responses = 0

    # Setup

    async def reset(self):
        dut = self.dut

        # Give the reset a falling edge before the first clock, whatever the start state
        dut.core_rst_ni.value = 1
        await Timer(1, unit="ns")
        dut.core_rst_ni.value = 0
        await Timer(1, unit="ns")
        Clock(dut.core_clk_i, 1880, unit="ps").start()
        for name in ("token_valid_i", "chan_cmd_valid_i", "rate_write_valid_i", "sec_phase_valid_i",
                     "refill_req_ready_i", "refill_rsp_valid_i", "sec_req_ready_i", "sec_rsp_valid_i",
                     "loop_dump_ready_i", "bsync_dump_ready_i", "ring_dump_ready_i", "meas_ready_i",
                     "refill_max_clear_i", "dump_lost_status_i"):
            getattr(dut, name).value = 0
        for name in ("token_i", "epoch_number_i", "chan_cmd_i", "chan_cmd_number_i", "rate_write_i",
                     "sec_phase_i", "refill_rsp_i", "sec_rsp_i"):
            getattr(dut, name).value = 0
        dut.ev_ready_i.value = 1
        dut.start_ev_ready_i.value = 1
        dut.core_rst_ni.value = 0
        await ClockCycles(dut.core_clk_i, 4)
        dut.core_rst_ni.value = 1
        await ClockCycles(dut.core_clk_i, 2)

    def at(self, count, action):
        self.actions.setdefault(count, []).append(action)

    def after(self, cycles, action):
        """Run an action a number of core cycles after the current one."""
        self.cycle_actions.setdefault(self.cycle + cycles, []).append(action)

    # Channel operations, each scheduled on the sample count at which firmware would issue it

    def start(self, channel, chips, start_count, lead=60, chip=0, fraction=0, code_rate=0x6000_0000,
              carrier_rate=0, carrier_phase=0, spacing=15, dump_periods=1, boc=0, band=0,
              sec_slot=None, sec_index=0, sec_enable=True):
        chips = np.asarray(chips, dtype=np.uint8)
        self.gen[channel] = (self.gen[channel] + 1) & 0xF
        gen = self.gen[channel]
        secondary = None if sec_slot is None else self.secondary[sec_slot]
        kwargs = dict(chip=chip, fraction=fraction, code_rate=code_rate, carrier_rate=carrier_rate,
                      carrier_phase=carrier_phase, spacing=spacing, dump_periods=dump_periods,
                      secondary=secondary, sec_index=sec_index, boc=boc, band=band, gen=gen,
                      sec_enable=sec_enable)
        run = Run((chips, start_count, kwargs))
        self.runs.setdefault(channel, []).append(run)
        word = CMD.pack(op=OP_START, channel=channel, gen=gen, band=band, spacing=spacing,
                        dump_periods=dump_periods, boc=boc,
                        sec_enable=sec_slot is not None and sec_enable,
                        sec_slot=sec_slot or 0,
                        sec_length_m1=0 if secondary is None else len(secondary) - 1,
                        sec_index=sec_index, length=len(chips), start_chip=chip,
                        carrier_rate=carrier_rate, code_rate=code_rate, code_fraction=fraction,
                        carrier_phase=carrier_phase, start_count=start_count)

        def issue():
            first = (chip + len(chips) - 2) % len(chips)
            self.streams[channel] = {"gen": gen, "chips": chips, "first": first, "served": 0}
            self.cmd_queue.append(word)
        self.at(start_count - lead, issue)
        return run

    def stop(self, channel, count, delay=0):
        """Stop before sample count; a delay issues the command that many cycles into the slot."""
        run = self.runs[channel][-1]
        run.stop = count

        def issue():
            self.cmd_queue.append(CMD.pack(op=OP_STOP, channel=channel))
        self.at(count - 1, lambda: self.after(delay, issue))

    def update(self, channel, count, tag, carrier_rate=None, code_rate=None, spacing=None,
               dump_periods=None, sec_index=None, delay=0):
        """Update before sample count; a delay issues the command that many cycles into the slot."""
        run = self.runs[channel][-1]
        run.events.append(("update", count, dict(carrier_rate=carrier_rate, code_rate=code_rate,
                                                 spacing=spacing, dump_periods=dump_periods,
                                                 sec_index=sec_index)))
        word = CMD.pack(op=OP_UPDATE, channel=channel, gen=self.gen[channel], tag=tag,
                        set_carrier=carrier_rate is not None, set_code=code_rate is not None,
                        set_spacing=spacing is not None, set_periods=dump_periods is not None,
                        set_sec=sec_index is not None, carrier_rate=carrier_rate or 0,
                        code_rate=code_rate or 0, spacing=spacing or 0,
                        dump_periods=dump_periods or 0, sec_index=sec_index or 0)
        self.at(count - 1, lambda: self.after(delay, lambda: self.cmd_queue.append(word)))

    def rate_write(self, channel, count, carrier_rate, code_rate, gen=None):
        run = self.runs[channel][-1]
        gen = self.gen[channel] if gen is None else gen
        if gen == self.gen[channel]:
            run.events.append(("rate", count, (carrier_rate, code_rate)))
        word = RATE.pack(channel=channel, gen=gen, carrier_rate=carrier_rate, code_rate=code_rate)
        self.at(count - 1, lambda: self.rate_queue.append(word))

    def clear_dump_lost(self, count):
        """Let firmware's W1C write of ERR_STATUS[4] land in the first cycle of a slot."""
        self.at(count, lambda: self.err_clears.add(self.cycle))

    def phase_write(self, channel, count, sec_index, gen=None):
        run = self.runs[channel][-1]
        gen = self.gen[channel] if gen is None else gen
        if gen == self.gen[channel]:
            run.events.append(("phase", count, sec_index))
        word = PHASE.pack(channel=channel, gen=gen, sec_index=sec_index)
        self.at(count - 1, lambda: self.phase_queue.append(word))

    # Expected results

    def model(self, channel):
        """Dumps and measurements of one channel from the transaction model."""
        ch = Channel(channel)
        epochs = list(self.epochs)
        for run in self.runs.get(channel, []):
            chips, start_count, kwargs = run.start
            ch.start(chips, start_count, **kwargs)
            band = kwargs["band"]
            for kind, count, args in run.events:
                if kind == "update":
                    ch.update(count, **args)
                elif kind == "rate":
                    ch.rate_write(count, *args)
                else:
                    ch.secondary_phase(count, args)
            if run.stop is not None:
                ch.stop(run.stop)
            ch.run(self.i[band], self.q[band], 0, epochs=epochs)
        return ch

    def boundaries(self, channel, first, last):
        """Sample counts in [first, last] at which the channel's latest run wraps its code."""
        ch = Channel(channel)
        run = self.runs[channel][-1]
        chips, start_count, kwargs = run.start
        ch.start(chips, start_count, **kwargs)
        for kind, count, args in run.events:
            if kind == "update":
                ch.update(count, **args)
            elif kind == "rate":
                ch.rate_write(count, *args)
            else:
                ch.secondary_phase(count, args)
        band = kwargs["band"]
        found = []
        n = start_count
        previous = ch.period_count
        while n <= last:
            ch.run(self.i[band][n:n + 1], self.q[band][n:n + 1], n)
            n += 1
            if ch.period_count != previous and n - 1 >= first:
                found.append(n)
            previous = ch.period_count
        return found

    def quiet(self, channel, count, margin=3):
        """Move count forward until no boundary of the channel lies within the margin."""
        while self.boundaries(channel, count - margin, count + margin):
            count += 2 * margin + 1
        return count

    # Simulation

    def _choose(self, name):
        if name in self.hold and self.cycle < self.hold[name]:
            return 0
        return int(self.rng.random() < self.ready[name])

    def _refill(self, request):
        self.refills += 1
        stream = self.streams.get(request["channel"])
        if stream is not None and stream["gen"] == request["gen"]:
            chips = stream["chips"]
            base = stream["first"] + 32 * stream["served"]
            stream["served"] += 1
            bits = 0
            for b in range(32):
                bits |= int(chips[(base + b) % len(chips)]) << b
        else:
            self.stale_refills += 1
            bits = self.rng.getrandbits(32)
        due = max(self.cycle + self.refill_latency(request), self.refill_due + 1)
        self.refill_due = due
        self.refill_queue.append((due, REFILL_RSP.pack(channel=request["channel"], gen=request["gen"],
                                                       half=request["half"], chips=bits)))

    def _secondary(self, request):
        chips = self.secondary[request["slot"]]
        due = max(self.cycle + self.rng.randint(2, 8), self.sec_due + 1)
        self.sec_due = due
        self.sec_queue.append((due, SEC_RSP.pack(channel=request["channel"], index=request["index"],
                                                 chip=int(chips[request["index"]]))))

    async def run(self, cycles_after=400, until=None):
        dut = self.dut
        end_count = self.total if until is None else until
        drain = None
        epoch_number = 0
        while True:
            await FallingEdge(dut.core_clk_i)
            token = 0
            if self.cycle % SLOT == 0 and self.count < end_count:
                for action in self.actions.pop(self.count, []):
                    action()
                epoch = self.count in self.epochs
                samples = {f"sample{b}": (int(self.q[b][self.count]) & 15) << 4
                           | (int(self.i[b][self.count]) & 15) for b in range(self.i.shape[0])}
                dut.token_i.value = TOKEN.pack(present=1, epoch=epoch, count=self.count, **samples)
                dut.epoch_number_i.value = epoch_number
                if epoch:
                    epoch_number += 1
                token = 1
                self.slot_count = self.count
                self.count += 1
            elif self.count >= end_count and drain is None:
                drain = self.cycle + cycles_after
            dut.token_valid_i.value = token
            dut.dump_lost_status_i.value = self.err_status >> ERR_DUMP_LOST & 1

            for action in self.cycle_actions.pop(self.cycle, []):
                action()

            # Offer commands and writes
            if self.cmd_current is None and self.cmd_queue:
                self.cmd_current = self.cmd_queue.popleft()
                self.cmd_number += 1
            dut.chan_cmd_valid_i.value = self.cmd_current is not None
            dut.chan_cmd_i.value = self.cmd_current or 0
            dut.chan_cmd_number_i.value = self.cmd_number & 0xFFFF
            if self.rate_current is None and self.rate_queue:
                self.rate_current = self.rate_queue.popleft()
            dut.rate_write_valid_i.value = self.rate_current is not None
            dut.rate_write_i.value = self.rate_current or 0
            if self.phase_current is None and self.phase_queue:
                self.phase_current = self.phase_queue.popleft()
            dut.sec_phase_valid_i.value = self.phase_current is not None
            dut.sec_phase_i.value = self.phase_current or 0

            # Return responses that are due
            valid = bool(self.refill_queue) and self.refill_queue[0][0] <= self.cycle
            dut.refill_rsp_valid_i.value = valid
            if valid:
                word = self.refill_queue.popleft()[1]
                response = REFILL_RSP.unpack(word)
                stream = self.streams.get(response["channel"])
                if stream is None or stream["gen"] != response["gen"]:
                    self.stale_responses += 1
                dut.refill_rsp_i.value = word
            valid = bool(self.sec_queue) and self.sec_queue[0][0] <= self.cycle
            dut.sec_rsp_valid_i.value = valid
            if valid:
                dut.sec_rsp_i.value = self.sec_queue.popleft()[1]

            ready = {name: self._choose(name) for name in self.ready}
            dut.loop_dump_ready_i.value = ready["loop"]
            dut.bsync_dump_ready_i.value = ready["bsync"]
            dut.ring_dump_ready_i.value = ready["ring"]
            dut.meas_ready_i.value = ready["meas"]
            dut.refill_req_ready_i.value = ready["refill"]
            dut.sec_req_ready_i.value = ready["sec"]
            dut.start_ev_ready_i.value = int(self.start_ready)

            await ReadOnly()
            if self.cmd_current is not None and dut.chan_cmd_ready_o.value:
                self.cmd_current = None
            if self.rate_current is not None and dut.rate_write_ready_o.value:
                self.rate_current = None
            if self.phase_current is not None and dut.sec_phase_ready_o.value:
                self.phase_current = None
            if ready["refill"] and dut.refill_req_valid_o.value:
                self._refill(REFILL_REQ.unpack(int(dut.refill_req_o.value)))
            if ready["sec"] and dut.sec_req_valid_o.value:
                self._secondary(SEC_REQ.unpack(int(dut.sec_req_o.value)))
            for name in ("loop", "bsync", "ring"):
                if ready[name] and getattr(dut, f"{name}_dump_valid_o").value:
                    self.branch[name].append(int(dut.dump_o.value))
            if ready["meas"] and dut.meas_valid_o.value:
                self.meas.append(MEAS.unpack(int(dut.meas_o.value)))
            self._err_status(dut)
            if dut.ev_valid_o.value:
                self.events.append(EVENT.unpack(int(dut.ev_o.value)))
            if self.start_ready and dut.start_ev_valid_o.value:
                self.events.append(EVENT.unpack(int(dut.start_ev_o.value)))
            if dut.late_start_o.value:
                self.late_pulses += 1
            self.cycle += 1
            if self.cycle % 20000 == 0:
                dut._log.info(f"cycle {self.cycle}, sample {self.count}, "
                              f"{len(self.branch['loop'])} dumps")
            if drain is not None and self.cycle >= drain:
                break

    def _err_status(self, dut):
        """Collect the loss pulse and update ERR_STATUS[4] as the registers do."""
        loss = None
        if dut.loss_valid_o.value:
            loss = LOSS.unpack(int(dut.loss_o.value))
            if loss["kind"] == LOSS_DUMP:
                loss["status_gen"] = self.status(loss["channel"])["gen"]
            self.losses.append(loss)
            self.loss_cycles.append(self.cycle)
        dump_loss = loss is not None and loss["kind"] == LOSS_DUMP
        clear = self.cycle in self.err_clears
        if dump_loss and self.clear_on_loss and self.err_status >> ERR_DUMP_LOST & 1:
            self.clear_on_loss -= 1
            self.clears_met += 1
            clear = True
        self.err_status, rose = next_status(self.err_status, int(dump_loss) << ERR_DUMP_LOST,
                                            int(clear) << ERR_DUMP_LOST)
        if rose:
            self.rises.append((self.cycle, loss, self.slot_count))

    def status(self, channel):
        word = int(self.dut.chan_status_o.value)
        return STATUS.unpack(word >> (13 * channel))

    # Checks

    def dumps_of(self, channel):
        out = []
        for word in self.branch["loop"]:
            d = DUMP.unpack(word)
            if d["channel"] == channel:
                d["sums"] = dump_sums(d["sums"])
                out.append(d)
        return out

    def check_branches(self):
        assert self.branch["loop"] == self.branch["bsync"] == self.branch["ring"], \
            "the three dump branches saw different streams"

    def check_channel(self, channel, lost=()):
        """Compare one channel's dumps with the model, skipping the (generation, sequence number)
        pairs lost in the FIFO."""
        log = self.dut._log
        ch = self.model(channel)
        expected = [d for d in ch.dumps if (d.gen, d.seq) not in lost]
        got = self.dumps_of(channel)
        assert len(got) == len(expected), \
            f"channel {channel}: {len(got)} dumps, model has {len(expected)}"
        for n, (g, e) in enumerate(zip(got, expected)):
            want = dict(gen=e.gen, seq=e.seq, tag=e.tag, periods=e.periods, short=int(e.short),
                        long=int(e.long), boundary_count=e.boundary_count)
            have = {k: g[k] for k in want}
            assert have == want, f"channel {channel} dump {n}: header {have}, model {want}"
            sums = [tuple(int(x) for x in row) for row in e.sums]
            assert g["sums"] == sums, f"channel {channel} dump {n}: sums {g['sums']}, model {sums}"
        log.info(f"channel {channel}: {len(got)} dumps match the model "
                 f"({sum(d['short'] for d in got)} short)")
        return got, ch

    def check_dump_losses(self, channel, upto):
        """Match the channel's dump-loss reports with the model's dumps that closed before sample
        upto and never arrived. The counts must add up to the lost dumps, each report must carry
        the generation of the first loss that it counts, and each dump that arrives must carry the
        lost flag exactly when the dump before it in its run was lost. Returns the lost (generation,
        sequence number) pairs and the reports. A report may come at most LOSS_REPORT_CYCLES after
        the start of the slot of each boundary whose loss it counts, and the bench's slot of sample
        n starts in cycle 13 n."""
        ch = self.model(channel)
        arrived = {(d["gen"], d["seq"]): d for d in self.dumps_of(channel)}
        closed = [d for d in ch.dumps if d.boundary_count < upto]
        lost = [(d.gen, d.seq) for d in closed if (d.gen, d.seq) not in arrived]
        boundary = {(d.gen, d.seq): d.boundary_count for d in closed}
        reports = [(x, cycle) for x, cycle in zip(self.losses, self.loss_cycles)
                   if x["kind"] == LOSS_DUMP and x["channel"] == channel]
        counted = sum(x["count"] for x, _ in reports)
        assert counted == len(lost), \
            f"channel {channel}: reports count {counted} losses, the model lost {len(lost)} dumps"
        first = 0
        for n, (report, cycle) in enumerate(reports):
            assert report["count"] > 0, f"channel {channel}: report {n} counts no loss"
            want = lost[first][0]
            assert report["gen"] == want, \
                f"channel {channel}: report {n} carries generation {report['gen']}, the first " \
                f"dump it counts ({lost[first]}) has generation {want}"
            wait = cycle - SLOT * boundary[lost[first]]
            assert wait <= LOSS_REPORT_CYCLES, \
                f"channel {channel}: report {n} comes {wait} cycles after its first loss's slot"
            self.longest_report_wait = max(self.longest_report_wait, wait)
            first += report["count"]
        for d in closed:
            got = arrived.get((d.gen, d.seq))
            if got is not None:
                behind = d.seq > 0 and (d.gen, d.seq - 1) in lost
                assert got["lost_before"] == int(behind), \
                    f"channel {channel}: lost flag of dump {d.gen}/{d.seq}"
        return set(lost), [x for x, _ in reports]

    def check_measurements(self, channel):
        ch = self.model(channel)
        got = [m for m in self.meas if m["channel"] == channel]
        assert len(got) == len(ch.measurements), \
            f"channel {channel}: {len(got)} measurements, model has {len(ch.measurements)}"
        for g, e in zip(got, ch.measurements):
            want = dict(gen=e.gen, period_count=e.period_count & 0x7FFF, chip=e.chip,
                        code_fraction=e.fraction, carrier_phase=e.carrier_phase,
                        carrier_cycles=e.carrier_cycles & M32, carrier_rate=e.carrier_rate & M32,
                        code_rate=e.code_rate)
            have = {k: g[k] for k in want}
            assert have == want, f"channel {channel} epoch {e.count}: {have}, model {want}"
        return got


REFILL_MAX_LIMIT = 0xFFFF

# Cycles from a refill's response at the slice to its place in CODE_REFILL_MAX
REFILL_MAX_DELAY = 4


class RefillTimer:
    """Time every refill at the slice ports and check the correlator's read-clear maximum.

    A refill runs from the first cycle a slice presents its request to the cycle the response
    reaches that slice. A clear in cycle t returns the maximum of the refills whose responses came
    at least REFILL_MAX_DELAY cycles earlier and after the previous clear's share.
    """

    def __init__(self, dut, slices, contexts, rng, clear_every=None):
        self.dut = dut
        self.slices = [dut.u_corr.gen_slice[s].u_slice for s in range(slices)]
        self.contexts = contexts
        self.rng = rng
        self.clear_every = clear_every
        self.cycle = 0
        self.first_seen = [None] * slices
        self.requested = {}
        self.latencies = []
        self.reads = []
        self.last_clear = -REFILL_MAX_DELAY
        self.clear_next = False
        self.read_wanted = False

    def expected(self, clear_cycle, previous):
        window = [latency for cycle, latency in self.latencies
                  if previous - REFILL_MAX_DELAY < cycle <= clear_cycle - REFILL_MAX_DELAY]
        return min(max(window, default=0), REFILL_MAX_LIMIT)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.core_clk_i)
            clear = self.clear_next or self.read_wanted
            self.read_wanted = False
            dut.refill_max_clear_i.value = int(clear)
            await ReadOnly()
            if clear:
                got = int(dut.refill_max_o.value)
                self.reads.append((self.cycle, got, self.expected(self.cycle, self.last_clear)))
                self.last_clear = self.cycle
            for s, slice_ in enumerate(self.slices):
                if int(slice_.refill_req_valid_o.value):
                    if self.first_seen[s] is None:
                        self.first_seen[s] = self.cycle
                    if int(slice_.refill_req_ready_i.value):
                        request = REFILL_REQ.unpack(int(slice_.refill_req_o.value))
                        self.requested[(s, request["channel"] % self.contexts)] = self.first_seen[s]
                        self.first_seen[s] = None
                if int(slice_.refill_rsp_valid_i.value):
                    key = (s, int(slice_.refill_rsp_context_i.value))
                    self.latencies.append((self.cycle, self.cycle - self.requested.pop(key)))
            self.cycle += 1
            self.clear_next = bool(self.clear_every) and self.rng.random() < 1 / self.clear_every

    async def read(self):
        """Clear in the next cycle and return the value read with the expected one."""
        count = len(self.reads)
        self.read_wanted = True
        while len(self.reads) == count:
            await FallingEdge(self.dut.core_clk_i)
        return self.reads[-1][1:]

    def check(self):
        wrong = [(cycle, got, want) for cycle, got, want in self.reads if got != want]
        assert not wrong, f"{len(wrong)} of {len(self.reads)} reads differ, first {wrong[:3]}"


def slice_shape(dut):
    """Slices and contexts per slice of the build under test."""
    slices = len(list(dut.u_corr.gen_slice))
    return slices, len(dut.chan_status_o) // 13 // slices
