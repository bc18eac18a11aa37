# Block-level transaction model

from dataclasses import dataclass, field

import numpy as np

from . import bsync, codes, commands, loop, records
from .errors import ERR_DUMP_COPY_LOST, ERR_DUMP_LOST, next_status
from .channel import Channel
from .commands import (OP_ACQ, OP_BITSYNC, OP_CHAN_CODE, OP_CHAN_LOOP, OP_CHAN_START,
                       OP_CHAN_STOP, OP_CHAN_UPDATE, OP_CODE_LOAD, OP_EPOCH,
                       OP_LEGENDRE_BUILD, OP_PPS, OP_SECONDARY_LOAD, OP_SECONDARY_SEARCH,
                       REJ_BAD_ARGUMENT, REJ_BAD_CHANNEL, REJ_BAD_OPCODE, REJ_CHANNEL_BUSY,
                       REJ_CHANNEL_IDLE, REJ_LOAD_ERROR, REJ_NO_CODE, REJ_QUEUE_FULL,
                       REJ_SLOT_IN_USE, REJ_UNIT_ABSENT)
from .frontend import Agc, DcRemoval

NUM_CHANNELS = 104
ACQ_CHANNEL = 104
ACQ_MIN_CHIPS_PER_MS = 256
START_IN_TIME = 2048
BITSYNC_SLOTS = 32
SECONDARY_MAX_CHIPS = 2048
ERR_CMD_REJECTED = 1
ERR_SAMPLE_GAP = 3
ERR_LATE_START = 12
LOSS_COUNT_MAX = 0xFFFF
NUM_BANDS_MAX = 3
FE_CTRL_AGC_LOG2 = 0x0F00
FE_BAND_BASE = 0x080
FE_BAND2_BASE = 0x180
LOOP_WRITE_DELAY = 1
CYCLES_PER_SAMPLE = 13
DUMP_BURST_CYCLES = 6660
DEFAULT_PPS_PERIOD = 40_920_000


# Samples from a search's last correlated boundary by which its pass and phase write are over:
# twice the specification's estimate of the pass, after a full burst of 104 dumps has drained
# (6,660 cycles). A stop before then may still abort the search.
def search_settle_samples(length, periods):
    cycles = 2 * (length * (-(-min(periods, length) // 64) + 1) + 10) + DUMP_BURST_CYCLES
    return -(-cycles // CYCLES_PER_SAMPLE)


class Rejected(Exception):
    def __init__(self, cause):
        super().__init__(cause)
        self.cause = cause


def _check(condition, cause):
    if not condition:
        raise Rejected(cause)


@dataclass
class DumpFollower:
    ch: int
    gen: int
    after: int
    prompts: list = field(default_factory=list)
    first_seq: int = None
    skipping: bool = True
    next_seq: int = None
    last_boundary: int = 0

    # Skip up to the first dump that closes after the command, then take consecutive dumps
    def take(self, dump):
        if dump.gen != self.gen:
            return None
        if self.skipping:
            self.skipping = dump.boundary_count <= self.after
            return None
        if self.first_seq is None:
            self.first_seq = dump.seq
        elif dump.seq != self.next_seq:
            return False
        self.next_seq = (dump.seq + 1) & 0xFFFF
        self.last_boundary = dump.boundary_count
        self.prompts.append(int(dump.sums[2][0]))
        return True


@dataclass
class BitSyncJob(DumpFollower):
    engine: bsync.BitSyncJob = None


@dataclass
class SecondaryJob(DumpFollower):
    periods: int = 0
    apply: bool = False
    chips: np.ndarray = None


class Block:
    def __init__(self, num_bands=3, has_weil=True, has_loop=True, memory=None, has_acq=True,
                 has_bsync=True):
        self.num_bands = num_bands
        self.has_weil = has_weil
        self.has_loop = has_loop
        self.has_acq = has_acq
        self.has_bsync = has_bsync
        self.memory = memory
        self.channels = [Channel(c) for c in range(NUM_CHANNELS)]
        self.gen = [0] * NUM_CHANNELS
        self.loop_enable = [False] * NUM_CHANNELS
        self.staged = {}
        self.started_code = {}
        self.staged_loop = {}
        self.loops = {}
        self.lost = set()
        self.lost_pending = set()
        self.copies_lost = set()
        self.loss_counts = [[0, 0] for _ in range(NUM_CHANNELS)]
        self.secondary = {}
        self.sec_applying = set()
        self.code_ram = codes.CodeRam()
        self.dc = [DcRemoval() for _ in range(NUM_BANDS_MAX)]
        self.agc = [Agc(12) for _ in range(NUM_BANDS_MAX)]
        self.fe_ctrl = 0x0C00
        self.count = 0
        self.schedule = []
        self.cmd_number = 0
        self.reject_count = 0
        self.err_status = 0
        self.gap_count = 0
        self.events = []
        self.dumps = {c: [] for c in range(NUM_CHANNELS)}
        self.measurements = {c: [] for c in range(NUM_CHANNELS)}
        self.acq_jobs = []
        self.bitsync_jobs = []
        self.secondary_job = None
        self.search_settles = {}
        self.epoch_period = 0
        self.epoch_next = None
        self.epoch_number = 0
        self.epoch_count = 0
        self.pps_settings = []
        self.uncertain = []

    # Host side

    def command(self, at, cmd):
        number = self.cmd_number
        self.cmd_number = (self.cmd_number + 1) & 0xFFFF
        self.schedule.append((at, number, cmd))
        self.schedule.sort(key=lambda item: (item[0], item[1]))
        return number

    # The DC-removal bit of a band that the build lacks reads 0
    def set_fe_ctrl(self, value):
        self.fe_ctrl = value & (FE_CTRL_AGC_LOG2 | ((1 << self.num_bands) - 1))
        for agc in self.agc:
            agc.log2 = (value >> 8) & 0xF

    def register(self, address):
        if address == 0x000:
            return 0x415A_4731
        if address == 0x004:
            return (self.num_bands | (int(self.has_weil) << 2) | (int(self.has_loop) << 3)
                    | (NUM_CHANNELS << 8) | (7 << 16) | (13 << 20))
        if address == 0x008:
            return self.fe_ctrl
        if address == 0x018:
            return self.err_status
        if address == 0x04C:
            return self.reject_count
        if address == 0x050:
            return (self.count - 1) & 0xFFFF_FFFF if self.count else 0
        if address == 0x058:
            return self.epoch_count & 0xFFFF_FFFF
        if address == 0x060:
            return self.gap_count
        if FE_BAND_BASE <= address < FE_BAND_BASE + 32:
            return self.band_register(*divmod(address - FE_BAND_BASE, 16))
        if FE_BAND2_BASE <= address < FE_BAND2_BASE + 12:
            return self.band_register(2, address - FE_BAND2_BASE)
        if 0x400 <= address < 0x400 + 4 * NUM_CHANNELS:
            return self.chan_status(address // 4 - 0x100)
        raise KeyError(f"register 0x{address:03x} is not modeled")

    # Band registers of a band that the build lacks read 0
    def band_register(self, band, offset):
        if band >= self.num_bands:
            return 0
        if offset == 0:
            return self.agc[band].mag
        if offset == 4:
            return self.agc[band].sat
        if offset == 8:
            return self.dc[band].register()
        return 0

    def chan_status(self, ch):
        channel = self.channels[ch]
        route = self.loops.get(ch)
        word = int(channel.active) | (self.gen[ch] << 1) | ((channel.tag if channel.active else 0) << 8)
        if route is not None:
            state = route["state"]
            word |= (int(state.phase_locked) << 5) | (int(state.code_locked) << 6)
            word |= (state.cn0_word & 0xFFFF) << 16
        if any(job.ch == ch for job in self.bitsync_jobs):
            word |= 1 << 7
        return word

    # Declare a dump lost in the correlator, so no unit and no ring receives it
    def lose_dump(self, ch, gen, seq):
        self.lost.add((ch, gen & 0xF, seq & 0xFFFF))

    # Declare a dump whose ring copy is lost, so the units still receive it but the ring does not
    def lose_copy(self, ch, gen, seq):
        self.copies_lost.add((ch, gen & 0xF, seq & 0xFFFF))

    # Report losses as the interface specification gives them (Global registers, Channel
    # registers, Event record). Each loss counts in its half of CHAN_LOSS and sets its ERR_STATUS
    # bit, and only the loss that finds the bit clear raises DUMP_LOST or DUMP_COPY_LOST

    def report_dump_lost(self, ch, gen, count):
        self._report_loss(ch, gen, count, 0, ERR_DUMP_LOST, records.EV_DUMP_LOST)

    def report_copy_lost(self, ch, gen, count):
        self._report_loss(ch, gen, count, 1, ERR_DUMP_COPY_LOST, records.EV_DUMP_COPY_LOST)

    def _report_loss(self, ch, gen, count, half, bit, event_type):
        counts = self.loss_counts[ch]
        counts[half] = min(counts[half] + 1, LOSS_COUNT_MAX)
        self.err_status, rose = next_status(self.err_status, 1 << bit)
        if rose:
            self.events.append(records.EventRecord(0, event_type, ch, gen & 0xF, count))

    def write_err_status(self, value):
        self.err_status, _ = next_status(self.err_status, 0, value & 0xFFFF_FFFF)

    # IRQ_STATUS[4] follows ERR_STATUS and is cleared only there
    @property
    def irq_error(self):
        return self.err_status != 0

    def read_chan_loss(self, ch):
        lost, copies = self.loss_counts[ch]
        self.loss_counts[ch] = [0, 0]
        return lost | copies << 16

    # Sample side

    def run(self, i0, q0, i1=None, q1=None, valid=None, i2=None, q2=None):
        n = len(i0)
        valid = np.ones(n, dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
        bands = [(i0, q0), (i1, q1), (i2, q2)][: self.num_bands]
        samples = []
        for b, (i, q) in enumerate(bands):
            i = np.where(valid, np.zeros(n) if i is None else i, 0).astype(np.int64)
            q = np.where(valid, np.zeros(n) if q is None else q, 0).astype(np.int64)
            enable = bool(self.fe_ctrl >> b & 1)

            # Leave invalid samples at zero and out of the DC accumulator and the AGC windows
            kept = self.dc[b].run(i[valid], q[valid], enable)
            y = [np.zeros(n, dtype=np.int64) for _ in range(2)]
            for part, values in zip(y, kept):
                part[valid] = values
            samples.append(tuple(y))
            self.agc[b].run(*kept)
        self.gap_count += int((~valid).sum())
        if (~valid).any():
            self.err_status |= 1 << ERR_SAMPLE_GAP
        start = self.count
        end = start + n
        position = start
        while position < end:
            while self.schedule and self.schedule[0][0] <= position:
                at, number, cmd = self.schedule.pop(0)
                self._execute(position, number, cmd)
            stop = min([end] + [s[0] for s in self.schedule if s[0] > position])
            self._advance(samples, start, position, stop)
            position = stop
        self.count = end

    def _epochs(self, a, b):
        if self.epoch_next is None:
            return []
        out = []
        while self.epoch_next < b:
            if self.epoch_next >= a:
                out.append((self.epoch_next, self.epoch_number))
                self.epoch_number = (self.epoch_number + 1) & 0xFFFF_FFFF
                self.epoch_count = self.epoch_next
            if not self.epoch_period:
                self.epoch_next = None
                break
            self.epoch_next += self.epoch_period
        return out

    def _advance(self, samples, base, a, b):
        epochs = self._epochs(a, b)
        numbers = dict(epochs)
        counts = [e for e, _ in epochs]
        losses = []
        for ch, channel in enumerate(self.channels):
            if not channel.active:
                continue
            i, q = samples[channel.band]
            callback = self._dump_callback(ch) if self._follows(ch) else None
            dumps, meas = channel.run(i[a - base : b - base], q[a - base : b - base], a,
                                      epochs=counts, on_dump=callback)
            dumps = self._deliver(ch, dumps, losses)
            self.dumps[ch] += dumps
            for m in meas:
                m.epoch_number = numbers[m.count] & 0xFFFF
                self.measurements[ch].append(m)
        # Report the losses in sample order, the lower channel first where two meet on one sample
        for count, copy, ch, gen in sorted(losses):
            (self.report_copy_lost if copy else self.report_dump_lost)(ch, gen, count)
        for e, number in epochs:
            self.events.append(records.epoch_event(number, e))

    # Mark the dump after a lost one and keep lost dumps from every consumer
    def _deliver(self, ch, dumps, losses):
        delivered = []
        for dump in dumps:
            key = (ch, dump.gen, dump.seq)
            if key in self.lost:
                self.lost_pending.add(ch)
                losses.append((dump.boundary_count, 0, ch, dump.gen))
                continue
            if ch in self.lost_pending:
                dump.lost_before = True
                self.lost_pending.discard(ch)
            if key in self.copies_lost:
                losses.append((dump.boundary_count, 1, ch, dump.gen))
                continue
            delivered.append(dump)
        return delivered

    def _follows(self, ch):
        job = self.secondary_job
        return (ch in self.loops or any(j.ch == ch for j in self.bitsync_jobs)
                or (job is not None and job.ch == ch))

    # Hand each dump to the loop and the jobs at its boundary, so their writes land in time
    def _dump_callback(self, ch):
        def on_dump(dump):
            if (ch, dump.gen, dump.seq) in self.lost:
                return
            if ch in self.loops:
                self._loop_dump(ch, dump)
            self._feed_jobs(ch, [dump])

        return on_dump

    # A bound set and a reseed apply at the first dump whose tag has reached theirs, and a
    # reseed that still waits drops the rate write of an earlier dump
    def _loop_dump(self, ch, dump):
        channel = self.channels[ch]
        route = self.loops[ch]
        if dump.gen != route["gen"]:
            return
        state = route["state"]
        bound = route["bound"]
        if bound is not None and (dump.tag - bound[0]) & 0xFF < 128:
            settings = bound[1]
            route["bound"] = None
            state.apply_settings(settings, enabled=settings.coefficients is not None)
        reseed = route["reseed"]
        if reseed is not None and (dump.tag - reseed[0]) & 0xFF < 128:
            route["reseed"] = None
            state.reseed(*reseed[1:])
        locks = len(state.events)
        rates = state.step(dump)
        if rates is not None and route["reseed"] is None:
            channel.rate_write(dump.boundary_count + LOOP_WRITE_DELAY, *rates)
        for phase, code in state.events[locks:]:
            self.events.append(records.EventRecord(
                0, records.EV_LOCK, ch, int(phase) | (int(code) << 1) | (dump.gen << 4),
                dump.boundary_count))

    # Long jobs fed from dumps

    # A job ends at its deciding or last needed sum, so a later sequence gap never reaches it
    def _feed_jobs(self, ch, dumps):
        for job in [j for j in self.bitsync_jobs if j.ch == ch]:
            for dump in dumps:
                taken = job.take(dump)
                if taken is False:
                    self._abort_bitsync(job)
                    break
                result = job.engine.push(job.prompts[-1]) if taken else None
                if result is not None:
                    self.events.append(records.bitsync_event(job.ch, result.status, result.edge,
                                                             job.first_seq, result.bits))
                    self.bitsync_jobs.remove(job)
                    break
        job = self.secondary_job
        if job is not None and job.ch == ch:
            for dump in dumps:
                taken = job.take(dump)
                if taken is False:
                    self._abort_secondary(job)
                    break
                if taken and len(job.prompts) == job.periods:
                    self._finish_secondary(job)
                    break

    def _abort_bitsync(self, job):
        self.events.append(records.bitsync_event(job.ch, bsync.ABORTED, 0, job.first_seq or 0, []))
        self.bitsync_jobs.remove(job)

    def _abort_secondary(self, job):
        self.events.append(records.secondary_event(job.ch, 0, False, 0, job.last_boundary,
                                                   status=bsync.ABORTED))
        self.secondary_job = None

    # Report the index of the first correlated period, and apply the index of the period
    # after the one that starts at the last correlated boundary
    def _finish_secondary(self, job):
        phase, magnitude = bsync.secondary_search(job.prompts, job.chips)
        if job.apply:
            slot = self.started_code[job.ch].sec_slot
            index = (phase + job.periods + 1) % len(job.chips)
            self.channels[job.ch].secondary_phase(job.last_boundary + 1, index,
                                                  secondary=self.secondary[slot])
        self.events.append(records.secondary_event(job.ch, phase, job.apply, magnitude,
                                                   job.last_boundary))
        self.secondary_job = None
        self.search_settles[job.ch] = job.last_boundary + search_settle_samples(len(job.chips),
                                                                                job.periods)

    # Dispatcher

    def _execute(self, t, number, cmd):
        try:
            handler = self.HANDLERS.get(cmd.opcode)
            _check(handler is not None, REJ_BAD_OPCODE)
            handler(self, t, number, commands.fields(cmd))
        except Rejected as error:
            self.reject_count += 1
            self.err_status |= 1 << ERR_CMD_REJECTED
            self.events.append(records.cmd_rejected(number, cmd.opcode, error.cause, t))

    def _channel(self, ch, limit=NUM_CHANNELS):
        _check(ch < limit, REJ_BAD_CHANNEL)

    def _chan_code(self, t, number, f):
        self._channel(f["ch"], NUM_CHANNELS + 1)
        code_type = f["code_type"]
        _check(code_type <= codes.CODE_MEMORY, REJ_BAD_ARGUMENT)
        _check(code_type == codes.CODE_LFSR or self.has_weil, REJ_UNIT_ABSENT)
        length = f["length"]
        _check(2 <= length <= 131_071, REJ_BAD_ARGUMENT)
        if code_type == codes.CODE_LFSR:
            _check(2 <= f["a_stages"] <= 17, REJ_BAD_ARGUMENT)
            _check(not f["b_enable"] or 2 <= f["b_stages"] <= 17, REJ_BAD_ARGUMENT)
        elif code_type == codes.CODE_WEIL:
            p = f["prime"]
            _check(7 <= p <= 16_383 and length == p + 7, REJ_BAD_ARGUMENT)
            _check(1 <= f["shift"] <= p - 1 and f["insert_at"] <= p - 1, REJ_BAD_ARGUMENT)
            _check(f["slot"] + -(-p // 4096) <= 128, REJ_BAD_ARGUMENT)
        else:
            _check(f["slot"] + -(-length // 4096) <= 128, REJ_BAD_ARGUMENT)
        _check(f["ch"] != ACQ_CHANNEL or not self.acq_jobs, REJ_CHANNEL_BUSY)
        self.staged[f["ch"]] = commands.code_from_fields(f)

    def _chan_start(self, t, number, f):
        ch = f["ch"]
        self._channel(ch)
        _check(f["band"] < self.num_bands, REJ_UNIT_ABSENT)
        _check(not f["loop_enable"] or self.has_loop, REJ_UNIT_ABSENT)
        code = self.staged.get(ch)
        _check(f["code_rate"] < (1 << 31) and 1 <= f["dump_periods"], REJ_BAD_ARGUMENT)
        if code is not None:
            _check(f["chip"] < code.length, REJ_BAD_ARGUMENT)
            if code.sec_enable:
                _check(f["sec_index"] < len(self.secondary.get(code.sec_slot, [])),
                       REJ_BAD_ARGUMENT)
        _check(code is not None, REJ_NO_CODE)
        _check(not self.channels[ch].active, REJ_CHANNEL_BUSY)
        self.gen[ch] = (self.gen[ch] + 1) & 0xF
        lead = f["start_count"] - t
        if lead <= 0:
            self.err_status |= 1 << ERR_LATE_START
            self.events.append(records.late_start(ch, self.gen[ch], number, t))
            return
        if lead < START_IN_TIME:
            self.uncertain.append((number, "start less than 2,048 samples ahead"))
        secondary = self.secondary.get(code.sec_slot) if code.sec_enable else None
        self.channels[ch].start(code, f["start_count"], chip=f["chip"], fraction=f["fraction"],
                                code_rate=f["code_rate"], carrier_rate=f["carrier_rate"],
                                carrier_phase=f["carrier_phase"], spacing=f["spacing"],
                                dump_periods=f["dump_periods"], secondary=secondary,
                                sec_index=f["sec_index"], band=f["band"], ram=self.code_ram,
                                gen=self.gen[ch])
        self.started_code[ch] = code
        if code.sec_enable:
            self.sec_applying.add(ch)
        else:
            self.sec_applying.discard(ch)
        self.loop_enable[ch] = bool(f["loop_enable"])
        self.lost_pending.discard(ch)
        self.staged_loop.pop(ch, None)
        self.loops.pop(ch, None)
        if self.has_loop:
            state = loop.LoopChannel(loop.LoopSettings(None), f["carrier_rate"], f["code_rate"],
                                     enabled=bool(f["loop_enable"]))
            self.loops[ch] = dict(gen=self.gen[ch], state=state, bound=None, reseed=None)

    def _chan_stop(self, t, number, f):
        ch = f["ch"]
        self._channel(ch)
        channel = self.channels[ch]
        if not channel.active:
            return
        channel.stop(t)
        channel.active = False
        if t <= self.search_settles.pop(ch, -1):
            self.uncertain.append((number, "stop while a search correlates or writes its phase"))
        self.sec_applying.discard(ch)
        self.loops.pop(ch, None)
        self.staged_loop.pop(ch, None)
        self._abort_jobs(ch)

    # Abort the bit syncs and the search of a channel, or those of its older runs
    def _abort_jobs(self, ch, keep_gen=None):
        for job in [j for j in self.bitsync_jobs if j.ch == ch and j.gen != keep_gen]:
            self._abort_bitsync(job)
        job = self.secondary_job
        if job is not None and job.ch == ch and job.gen != keep_gen:
            self._abort_secondary(job)

    def _chan_update(self, t, number, f):
        ch = f["ch"]
        self._channel(ch)
        _check(not f["loop"] or self.has_loop, REJ_UNIT_ABSENT)
        _check(f["dump_periods"] is None or f["dump_periods"] >= 1, REJ_BAD_ARGUMENT)
        channel = self.channels[ch]
        _check(channel.active, REJ_CHANNEL_IDLE)
        if f["sec_index"] is not None and ch in self.sec_applying:
            slot = self.started_code[ch].sec_slot
            _check(f["sec_index"] < len(self.secondary.get(slot, [])), REJ_BAD_ARGUMENT)
        tag = channel.update(t, carrier_rate=f["carrier_rate"], code_rate=f["code_rate"],
                             spacing=f["spacing"], dump_periods=f["dump_periods"],
                             sec_index=f["sec_index"])

        # Bind the staged set to this tag, replacing a set that still waits
        if f["loop"] and ch in self.staged_loop and ch in self.loops:
            self.loops[ch]["bound"] = (tag, self.staged_loop.pop(ch))

        # Make a reseed wait for this tag, merged with one that still waits
        rates = (f["carrier_rate"], f["code_rate"])
        if ch in self.loops and rates != (None, None):
            route = self.loops[ch]
            waiting = route["reseed"] or (tag, None, None)
            route["reseed"] = (tag,) + tuple(new if new is not None else old
                                             for new, old in zip(rates, waiting[1:]))

    def _chan_loop(self, t, number, f):
        ch = f["ch"]
        self._channel(ch)
        _check(self.has_loop, REJ_UNIT_ABSENT)
        _check(1 <= f["cn0_window"], REJ_BAD_ARGUMENT)
        _check(self.channels[ch].active, REJ_CHANNEL_IDLE)
        self.staged_loop[ch] = loop.LoopSettings(
            f["coefficients"] if f["enable"] else None, bool(f["third_order"]), bool(f["pilot"]),
            bool(f["fll"]), f["cn0_window"], f["phase_lock"], f["code_lock"], f["aiding"])

    # A slot is in use by an active channel's code, and by the code staged for the acquisition
    # pseudo-channel while a job is queued or running
    def _slots_in_use(self, first, count):
        used = set()
        holders = [self.started_code.get(ch) for ch, channel in enumerate(self.channels)
                   if channel.active]
        if self.acq_jobs:
            holders.append(self.staged.get(ACQ_CHANNEL))
        for code in holders:
            if code is not None and code.code_type != codes.CODE_LFSR:
                size = code.prime if code.code_type == codes.CODE_WEIL else code.length
                used |= set(range(code.slot, code.slot + -(-size // 4096)))
        return bool(used & set(range(first, first + count)))

    def _read_memory(self, src, chips):
        data = self.memory(src, -(-chips // 64) * 8)
        _check(data is not None, REJ_LOAD_ERROR)
        return codes.unpack_chips(data, chips)

    def _code_load(self, t, number, f):
        _check(self.has_weil, REJ_UNIT_ABSENT)
        slots = -(-f["chips"] // 4096)
        _check(1 <= f["chips"] <= 524_288 and f["slot"] + slots <= 128, REJ_BAD_ARGUMENT)
        _check(f["src"] % 8 == 0, REJ_BAD_ARGUMENT)
        _check(not self._slots_in_use(f["slot"], slots), REJ_SLOT_IN_USE)
        self.code_ram.load(f["slot"], self._read_memory(f["src"], f["chips"]))
        self.events.append(records.cmd_done(number, OP_CODE_LOAD, t))

    def _secondary_load(self, t, number, f):
        slot = f["slot"]
        _check(f["src"] % 8 == 0 and f["chips"] <= SECONDARY_MAX_CHIPS, REJ_BAD_ARGUMENT)
        busy = any(self.channels[n].active and self.started_code[n].sec_slot == slot
                   for n in self.sec_applying)
        _check(not busy, REJ_SLOT_IN_USE)
        self.secondary[slot] = self._read_memory(f["src"], f["chips"])
        self.events.append(records.cmd_done(number, OP_SECONDARY_LOAD, t))

    def _legendre_build(self, t, number, f):
        _check(self.has_weil, REJ_UNIT_ABSENT)
        p = f["prime"]
        slots = -(-p // 4096)
        _check(7 <= p <= 16_383 and f["slot"] + slots <= 128, REJ_BAD_ARGUMENT)
        _check(not self._slots_in_use(f["slot"], slots), REJ_SLOT_IN_USE)
        self.code_ram.build_legendre(f["slot"], p)
        self.events.append(records.cmd_done(number, OP_LEGENDRE_BUILD, t))

    def _acq(self, t, number, f):
        coh = f["coh"]
        _check(self.has_acq and f["band"] < self.num_bands, REJ_UNIT_ABSENT)
        _check(1 <= f["noncoh"] <= 16 and coh * f["noncoh"] <= 16, REJ_BAD_ARGUMENT)
        _check(1 <= f["bins"] <= 64, REJ_BAD_ARGUMENT)
        _check(f["chips_per_ms"] >= ACQ_MIN_CHIPS_PER_MS, REJ_BAD_ARGUMENT)
        code = self.staged.get(ACQ_CHANNEL)
        if code is not None:
            _check(f["chips_per_ms"] % code.length == 0, REJ_BAD_ARGUMENT)
        _check(code is not None, REJ_NO_CODE)
        self.acq_jobs.append((number, f))

    def _bitsync(self, t, number, f):
        ch = f["ch"]
        self._channel(ch)
        _check(self.has_bsync, REJ_UNIT_ABSENT)
        ppb = f["periods_per_bit"]
        _check(2 <= ppb <= 20 and (f["tint_ms"] == 1 or ppb >= 3), REJ_BAD_ARGUMENT)
        _check(1 <= f["min_sums"] <= 480 and f["max_sums"] >= f["min_sums"], REJ_BAD_ARGUMENT)
        _check(self.channels[ch].active, REJ_CHANNEL_IDLE)
        _check(len(self.bitsync_jobs) < BITSYNC_SLOTS, REJ_QUEUE_FULL)
        self._abort_jobs(ch, keep_gen=self.gen[ch])
        engine = bsync.BitSyncJob(f["tint_ms"], ppb, round(f["margin"] * 256), f["min_sums"],
                                  f["max_sums"])
        self.bitsync_jobs.append(BitSyncJob(ch, self.gen[ch], t, engine=engine))

    def _secondary_search(self, t, number, f):
        ch = f["ch"]
        self._channel(ch)
        _check(self.has_bsync, REJ_UNIT_ABSENT)
        _check(1 <= f["periods"], REJ_BAD_ARGUMENT)
        channel = self.channels[ch]
        _check(channel.active, REJ_CHANNEL_IDLE)
        chips = self.secondary.get(self.started_code[ch].sec_slot)
        _check(ch not in self.sec_applying and chips is not None, REJ_BAD_ARGUMENT)
        _check(self.secondary_job is None, REJ_QUEUE_FULL)
        for job in [j for j in self.bitsync_jobs if j.ch == ch and j.gen != self.gen[ch]]:
            self._abort_bitsync(job)
        self.secondary_job = SecondaryJob(ch, self.gen[ch], t, periods=f["periods"],
                                          apply=bool(f["apply"]),
                                          chips=np.array(chips, dtype=np.uint8))

        # The dispatcher counts the channel as applying from the accepted search, before the
        # phase reaches the correlator
        if f["apply"]:
            self.sec_applying.add(ch)

    # A setting decides every sample from t on, so its first sample must not lie behind t. Before
    # the first sample SAMPLE_COUNT reads 0 and the slot sequencer is not running, so the first
    # sample must be above 1.
    @staticmethod
    def _lowest_first(t):
        return t if t else 2

    def _epoch(self, t, number, f):
        _check(f["period"] == 0 or f["first"] >= self._lowest_first(t), REJ_BAD_ARGUMENT)
        self.epoch_period = f["period"]
        self.epoch_next = f["first"] if f["period"] else None
        self.epoch_number = 0

    def _pps(self, t, number, f):
        stop = bool(f["stop"])
        period = f["period"] or DEFAULT_PPS_PERIOD
        _check(stop or (f["phase"] <= 12 and 1 <= f["width"] < period
                        and f["first"] >= self._lowest_first(t)), REJ_BAD_ARGUMENT)
        self.pps_settings.append((t, None if stop else dict(f, period=period)))

    def pps_pulses(self, until):
        """PPS pulses that rise before sample until, as (rise, phase, fall, cut).

        A pulse rises phase + 1 core cycles after the slot start of sample rise and falls at the
        same phase of sample fall. A later PPS command cuts a pulse in progress: cut is then True
        and fall is the sample before which the command took effect. A pulse of sample fall - 1
        that is cut may not rise at all, because the command can arrive before its phase.
        """
        pulses = []
        for index, (start, f) in enumerate(self.pps_settings):
            if f is None:
                continue
            end = self.pps_settings[index + 1][0] if index + 1 < len(self.pps_settings) else None
            for rise in range(f["first"], until, f["period"]):
                if end is not None and rise >= end:
                    break
                fall = rise + f["width"]
                cut = end is not None and fall >= end
                pulses.append((rise, f["phase"], end if cut else fall, cut))
        return pulses

    HANDLERS = {
        OP_CHAN_CODE: _chan_code, OP_CHAN_START: _chan_start, OP_CHAN_STOP: _chan_stop,
        OP_CHAN_UPDATE: _chan_update, OP_CHAN_LOOP: _chan_loop, OP_CODE_LOAD: _code_load,
        OP_SECONDARY_LOAD: _secondary_load, OP_LEGENDRE_BUILD: _legendre_build, OP_ACQ: _acq,
        OP_BITSYNC: _bitsync, OP_SECONDARY_SEARCH: _secondary_search, OP_EPOCH: _epoch,
        OP_PPS: _pps,
    }

    # Expected ring contents

    def dump_records(self, ch):
        return [records.DumpRecord.from_dump(d) for d in self.dumps[ch]]

    def measurement_records(self, ch):
        return [records.MeasRecord.from_measurement(m) for m in self.measurements[ch]]

    def event_records(self, kinds=None):
        return [e for e in self.events if kinds is None or e.event_type in kinds]
