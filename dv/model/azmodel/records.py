# Ring records

import struct
from dataclasses import dataclass, field

import numpy as np

RING_DUMP = 0
RING_MEAS = 1
RING_ACQ = 2
RING_EVENT = 3
REC_DUMP = 0x01
REC_MEAS = 0x02
REC_ACQ = 0x03
RECORD_BYTES = {0: 64, 1: 32, 2: 64, 3: 16}

EV_CMD_REJECTED = 0x10
EV_LATE_START = 0x11
EV_CMD_DONE = 0x12
EV_ACQ_DONE = 0x13
EV_SAMPLE_DISCONTINUITY = 0x20
EV_DUMP_LOST = 0x21
EV_DUMP_COPY_LOST = 0x22
EV_RING_FULL = 0x23
EV_RING_ERROR = 0x24
EV_LOCK = 0x30
EV_BITSYNC = 0x31
EV_SECONDARY = 0x32
EV_EPOCH = 0x40
EV_TIME_MARK = 0x41
EVENT_NAMES = {
    EV_CMD_REJECTED: "CMD_REJECTED", EV_LATE_START: "LATE_START", EV_CMD_DONE: "CMD_DONE",
    EV_ACQ_DONE: "ACQ_DONE",
    EV_SAMPLE_DISCONTINUITY: "SAMPLE_DISCONTINUITY", EV_DUMP_LOST: "DUMP_LOST",
    EV_DUMP_COPY_LOST: "DUMP_COPY_LOST", EV_RING_FULL: "RING_FULL", EV_RING_ERROR: "RING_ERROR",
    EV_LOCK: "LOCK", EV_BITSYNC: "BITSYNC", EV_SECONDARY: "SECONDARY", EV_EPOCH: "EPOCH",
    EV_TIME_MARK: "TIME_MARK",
}
BITSYNC_DECIDED = 1
BITSYNC_UNDECIDED = 2
BITSYNC_ABORTED = 3
TAP_NAMES = ("very_early", "early", "prompt", "late", "very_late")

M32 = 0xFFFF_FFFF


def _words(data, count):
    return list(struct.unpack(f"<{count}I", bytes(data[: 4 * count])))


def _pack(words):
    return struct.pack(f"<{len(words)}I", *[w & M32 for w in words])


def _sign(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _header(ring_seq, rtype, top):
    return (ring_seq & 0xFFFF) | ((rtype & 0xFF) << 16) | ((top & 0xFF) << 24)


@dataclass
class DumpRecord:
    ring_seq: int
    channel: int
    gen: int
    short: bool
    long: bool
    lost_before: bool
    tag: int
    periods: int
    seq: int
    boundary_count: int
    sums: np.ndarray

    def encode(self):
        words = [_header(self.ring_seq, REC_DUMP, self.channel & 0x7F),
                 (self.gen & 0xF) | (int(self.short) << 4) | (int(self.long) << 5)
                 | (int(self.lost_before) << 6) | ((self.tag & 0xFF) << 8)
                 | ((self.periods & 0xFF) << 16),
                 self.seq & 0xFFFF, 0, self.boundary_count & M32, self.boundary_count >> 32]
        words += [_sign(int(v), 28) for v in np.asarray(self.sums).reshape(-1)]
        return _pack(words)

    @classmethod
    def decode(cls, data):
        w = _words(data, 16)
        sums = np.array([_sign(v, 32) for v in w[6:16]], dtype=np.int64).reshape(5, 2)
        return cls(w[0] & 0xFFFF, (w[0] >> 24) & 0x7F, w[1] & 0xF, bool(w[1] >> 4 & 1),
                   bool(w[1] >> 5 & 1), bool(w[1] >> 6 & 1), (w[1] >> 8) & 0xFF,
                   (w[1] >> 16) & 0xFF, w[2] & 0xFFFF, w[4] | (w[5] << 32), sums)

    @classmethod
    def from_dump(cls, dump, ring_seq=0):
        return cls(ring_seq, dump.channel, dump.gen, dump.short, dump.long, dump.lost_before,
                   dump.tag, dump.periods, dump.seq, dump.boundary_count,
                   np.asarray(dump.sums, dtype=np.int64))

    def key(self):
        return (self.channel, self.gen, self.short, self.long, self.lost_before, self.tag,
                self.periods, self.seq, self.boundary_count, tuple(self.sums.reshape(-1).tolist()))

    def tap(self, name):
        return complex(*(int(v) for v in self.sums[TAP_NAMES.index(name)]))


@dataclass
class MeasRecord:
    ring_seq: int
    channel: int
    gen: int
    epoch_number: int
    chip: int
    period_count: int
    fraction: int
    carrier_phase: int
    carrier_cycles: int
    carrier_rate: int
    code_rate: int

    def encode(self):
        return _pack([_header(self.ring_seq, REC_MEAS, self.channel & 0x7F),
                      (self.gen & 0xF) | ((self.epoch_number & 0xFFFF) << 16),
                      (self.chip & 0x1FFFF) | ((self.period_count & 0x7FFF) << 17),
                      self.fraction, self.carrier_phase, self.carrier_cycles & M32,
                      self.carrier_rate, self.code_rate])

    @classmethod
    def decode(cls, data):
        w = _words(data, 8)
        return cls(w[0] & 0xFFFF, (w[0] >> 24) & 0x7F, w[1] & 0xF, w[1] >> 16, w[2] & 0x1FFFF,
                   w[2] >> 17, w[3], w[4], w[5], w[6], w[7])

    @classmethod
    def from_measurement(cls, meas, ring_seq=0):
        return cls(ring_seq, meas.channel, meas.gen, meas.epoch_number, meas.chip,
                   meas.period_count & 0x7FFF, meas.fraction, meas.carrier_phase,
                   meas.carrier_cycles & M32, meas.carrier_rate & M32, meas.code_rate & M32)

    def key(self):
        return (self.channel, self.gen, self.epoch_number, self.chip, self.period_count,
                self.fraction, self.carrier_phase, self.carrier_cycles, self.carrier_rate,
                self.code_rate)


@dataclass
class AcqRecord:
    ring_seq: int
    job_id: int
    status: int
    bins: int
    coh: int
    noncoh: int
    snapshot_count: int
    noise_floor: int
    peaks: list = field(default_factory=list)
    first_bin_hz: int = 0
    invalid_samples: int = 0
    saturated_frames: int = 0

    def encode(self):
        words = [_header(self.ring_seq, REC_ACQ, self.job_id),
                 (self.status & 0xFF) | ((self.bins & 0xFF) << 8) | (((self.coh - 1) & 0xF) << 16)
                 | ((self.noncoh & 0xFF) << 20),
                 self.snapshot_count & M32, self.snapshot_count >> 32, self.noise_floor]
        for value, point, bin_index in (list(self.peaks) + [(0, 0, 0)] * 3)[:3]:
            words += [value, (point & 0x1FFF) | ((bin_index & 0x7F) << 16)]
        words += [self.first_bin_hz & M32, min(self.invalid_samples, M32),
                  min(self.saturated_frames, 0xFFFF), 0, 0]
        return _pack(words)

    @classmethod
    def decode(cls, data):
        w = _words(data, 16)
        peaks = [(w[5 + 2 * j], w[6 + 2 * j] & 0x1FFF, (w[6 + 2 * j] >> 16) & 0x7F)
                 for j in range(3)]
        coh = ((w[1] >> 16) & 0xF) + 1
        return cls(w[0] & 0xFFFF, w[0] >> 24, w[1] & 0xFF, (w[1] >> 8) & 0xFF, coh,
                   (w[1] >> 20) & 0xFF, w[2] | (w[3] << 32), w[4], peaks, _sign(w[11], 32),
                   w[12], w[13] & 0xFFFF)

    def done_event(self, count=0, ring_seq=0):
        return acq_done(self.job_id, self.status, self.ring_seq, count, ring_seq)


@dataclass
class EventRecord:
    ring_seq: int
    event_type: int
    channel: int = 0
    word1: int = 0
    words23: int = 0

    @property
    def name(self):
        return EVENT_NAMES.get(self.event_type, f"0x{self.event_type:02x}")

    @property
    def sample_count(self):
        return self.words23

    def fields(self):
        t, w1, w23 = self.event_type, self.word1, self.words23
        if t == EV_CMD_REJECTED:
            return dict(opcode=w1 & 0xFF, cause=(w1 >> 8) & 0xFF, number=w1 >> 16)
        if t == EV_LATE_START:
            return dict(gen=w1 & 0xF, number=w1 >> 16)
        if t == EV_CMD_DONE:
            return dict(opcode=w1 & 0xFF, number=w1 >> 16)
        if t == EV_ACQ_DONE:
            return dict(job_id=w1 & 0xFF, status=(w1 >> 8) & 0xFF, acq_seq=w1 >> 16, count=w23)
        if t == EV_SAMPLE_DISCONTINUITY:
            return dict(fe_reset=w1 & 1, fifo_empty=(w1 >> 1) & 1, fifo_full=(w1 >> 2) & 1)
        if t in (EV_DUMP_LOST, EV_DUMP_COPY_LOST):
            return dict(gen=w1 & 0xF)
        if t == EV_RING_FULL:
            return dict(ring=w1 & 3)
        if t == EV_RING_ERROR:
            return dict(ring=w1 & 3, decerr=(w1 >> 2) & 1, index=w23 & M32)
        if t == EV_LOCK:
            return dict(phase_lock=w1 & 1, code_lock=(w1 >> 1) & 1, gen=(w1 >> 4) & 0xF, count=w23)
        if t == EV_BITSYNC:
            signs = [-1 if (w23 >> b) & 1 else 1 for b in range(64)]
            return dict(status=w1 & 3, edge=(w1 >> 2) & 0x3F, first_seq=w1 >> 16, signs=signs)
        if t == EV_SECONDARY:
            return dict(phase=w1 & 0x7FF, applied=(w1 >> 11) & 1, status=(w1 >> 12) & 3,
                        magnitude=w1 >> 16)
        if t == EV_EPOCH:
            return dict(number=w1, count=w23)
        if t == EV_TIME_MARK:
            return dict(phase=w1 & 0xF, count=w23)
        return {}

    def encode(self):
        return _pack([_header(self.ring_seq, self.event_type, self.channel & 0x7F), self.word1,
                      self.words23 & M32, self.words23 >> 32])

    @classmethod
    def decode(cls, data):
        w = _words(data, 4)
        return cls(w[0] & 0xFFFF, (w[0] >> 16) & 0xFF, (w[0] >> 24) & 0x7F, w[1],
                   w[2] | (w[3] << 32))

    def key(self):
        return (self.event_type, self.channel, self.word1, self.words23)


# Event word builders
def cmd_rejected(number, opcode, cause, count=0, ring_seq=0):
    return EventRecord(ring_seq, EV_CMD_REJECTED, 0,
                       (opcode & 0xFF) | ((cause & 0xFF) << 8) | ((number & 0xFFFF) << 16), count)


def cmd_done(number, opcode, count=0, ring_seq=0):
    return EventRecord(ring_seq, EV_CMD_DONE, 0, (opcode & 0xFF) | ((number & 0xFFFF) << 16),
                       count)


# One per acquisition record, carrying the record's own ring sequence
def acq_done(job_id, status, acq_seq, count=0, ring_seq=0):
    return EventRecord(ring_seq, EV_ACQ_DONE, 0,
                       (job_id & 0xFF) | ((status & 0xFF) << 8) | ((acq_seq & 0xFFFF) << 16), count)


def late_start(channel, gen, number, count=0, ring_seq=0):
    return EventRecord(ring_seq, EV_LATE_START, channel,
                       (gen & 0xF) | ((number & 0xFFFF) << 16), count)


def dump_lost(channel, gen, count=0, ring_seq=0):
    return EventRecord(ring_seq, EV_DUMP_LOST, channel, gen & 0xF, count)


def epoch_event(number, count, ring_seq=0):
    return EventRecord(ring_seq, EV_EPOCH, 0, number & M32, count)


def bitsync_event(channel, status, edge, first_seq, signs, ring_seq=0):
    bits = 0
    for b, s in enumerate(list(signs)[:64]):
        if s < 0:
            bits |= 1 << b
    return EventRecord(ring_seq, EV_BITSYNC, channel,
                       (status & 3) | ((edge & 0x3F) << 2) | ((first_seq & 0xFFFF) << 16), bits)


def secondary_event(channel, phase, applied, magnitude, count=0, ring_seq=0, status=1):
    return EventRecord(ring_seq, EV_SECONDARY, channel,
                       (phase & 0x7FF) | (int(applied) << 11) | ((status & 3) << 12)
                       | ((min(magnitude, 0xFFFF) & 0xFFFF) << 16),
                       count)


DECODERS = {0: DumpRecord, 1: MeasRecord, 2: AcqRecord, 3: EventRecord}


def decode(ring, data):
    return DECODERS[ring].decode(data)


# Read records first to last out of a ring image
def decode_ring(ring, image, first_index, last_index, size_log2):
    size = RECORD_BYTES[ring]
    slots = 1 << size_log2
    out = []
    for index in range(first_index, last_index):
        offset = (index % slots) * size
        out.append(decode(ring, image[offset : offset + size]))
    return out


async def read_ring(memory, base, ring, first_index, last_index, size_log2):
    size = RECORD_BYTES[ring]
    slots = 1 << size_log2
    out = []
    for index in range(first_index, last_index):
        data = await memory(base + (index % slots) * size, size)
        out.append(decode(ring, data))
    return out
