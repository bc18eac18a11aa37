# Tracking channel model

from dataclasses import dataclass, field

import numpy as np

from . import codes

MASK32 = 0xFFFF_FFFF
COS_TABLE = np.array([14, 6, -6, -14, -14, -6, 6, 14], dtype=np.int32)
SIN_TABLE = np.array([6, 14, 14, 6, -6, -14, -14, -6], dtype=np.int32)
TAP_OFFSETS = (2, 1, 0, -1, -2)
TAP_NAMES = ("very_early", "early", "prompt", "late", "very_late")
PROMPT = 2
ACC_BITS = 28
DUMP_MAX_SAMPLES = 818_400
TAG_MASK = 0xFF
GEN_MASK = 0xF
SEGMENT_MAX = 1 << 17


def wrap_signed(value, bits):
    half = 1 << (bits - 1)
    return ((np.asarray(value, dtype=np.int64) + half) & ((1 << bits) - 1)) - half


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x8000_0000 else value


def wipe(i, q, carrier_phase):
    index = (np.asarray(carrier_phase, dtype=np.int64) >> 29) & 7
    cos = COS_TABLE[index]
    sin = SIN_TABLE[index]
    i = np.asarray(i, dtype=np.int32)
    q = np.asarray(q, dtype=np.int32)
    return i * cos + q * sin, q * cos - i * sin


def tap_bit(chips, position, secondary=None, sec_ref=(0, 0), boc=0):
    length = len(chips)
    chip = position >> 4
    period = chip // length
    bit = chips[chip - period * length]
    if secondary is not None:
        s_ref, q_ref = sec_ref
        bit = bit ^ secondary[(s_ref + period - q_ref) % len(secondary)]
    if boc:
        bit = bit ^ ((position >> (4 - boc)) & 1).astype(np.uint8)
    return bit


@dataclass
class Dump:
    channel: int
    gen: int
    seq: int
    tag: int
    periods: int
    short: bool
    long: bool
    boundary_count: int
    start_count: int
    samples: int
    sums: np.ndarray
    first_period: int = 0
    lost_before: bool = False

    def tap(self, name):
        return complex(*self.sums[TAP_NAMES.index(name)])


@dataclass
class Measurement:
    channel: int
    gen: int
    count: int
    period_count: int
    chip: int
    fraction: int
    carrier_phase: int
    carrier_cycles: int
    carrier_rate: int
    code_rate: int
    epoch_number: int = 0


@dataclass
class Pending:
    arrival: int
    source: str
    carrier_rate: int = None
    code_rate: int = None
    spacing: int = None
    dump_periods: int = None
    sec_index: int = None
    tag: int = None
    loop: object = None
    anchor: int = None
    sec_code: object = None


@dataclass
class _Open:
    start: int
    whole: bool
    period: int = 0
    boundaries: int = 0
    acc: np.ndarray = field(default_factory=lambda: np.zeros((5, 2), dtype=np.int64))


class Channel:
    def __init__(self, number=0):
        self.number = number
        self.gen = 0
        self.active = False
        self.dumps = []
        self.measurements = []
        self.applied = []

    # Commands

    def start(self, code, start_count, chip=0, fraction=0, code_rate=0, carrier_rate=0,
              carrier_phase=0, spacing=15, dump_periods=1, secondary=None, sec_index=0,
              boc=None, band=0, ram=None, gen=None, sec_enable=True):
        if isinstance(code, codes.CodeDef):
            chips = codes.code_chips(code, ram)
            boc = code.boc if boc is None else boc
        else:
            chips = np.asarray(code, dtype=np.uint8)
        self.chips = np.ascontiguousarray(chips, dtype=np.uint8)
        self.length = len(self.chips)
        if not 0 <= chip < self.length:
            raise ValueError("start chip outside the code")
        if not 0 <= code_rate < (1 << 31):
            raise ValueError("code rate must be below half a chip per sample")
        self.boc = boc or 0
        # A channel can name a slot without applying it until a search applies its phase
        self.secondary = None if secondary is None else np.asarray(secondary, dtype=np.uint8)
        self.sec_enabled = self.secondary is not None and sec_enable
        self.sec_ref = (sec_index, 0)
        self.band = band
        self.gen = (self.gen + 1) & GEN_MASK if gen is None else gen & GEN_MASK
        self.active = True
        self.start_count = start_count
        self.next_count = start_count
        self.stop_count = None
        self.chip_count = chip
        self.fraction = fraction & MASK32
        self.code_rate = code_rate
        self.carrier_rate = to_signed32(carrier_rate)
        self.carrier_total = carrier_phase & MASK32
        self.spacing = spacing
        self.dump_periods = dump_periods
        self.tag = 0
        self.next_tag = 0
        self.seq = 0
        self.pending = []
        self.boundary_due = chip == 0
        self.open = _Open(start_count, whole=chip == 0)
        self._measured = None

    def stop(self, at_count):
        self.stop_count = at_count

    def update(self, at_count, carrier_rate=None, code_rate=None, spacing=None,
               dump_periods=None, sec_index=None, loop=None):
        self.next_tag = (self.next_tag + 1) & TAG_MASK
        self.pending.append(Pending(at_count, "command", carrier_rate, code_rate, spacing,
                                    dump_periods, sec_index, self.next_tag, loop))
        return self.next_tag

    def rate_write(self, at_count, carrier_rate, code_rate):
        self.pending.append(Pending(at_count, "loop", carrier_rate, code_rate))

    def secondary_phase(self, at_count, sec_index, anchor_period=None, secondary=None):
        code = None if secondary is None else np.asarray(secondary, dtype=np.uint8)
        if code is None and self.secondary is None:
            raise ValueError("a secondary phase needs the slot's chips")
        self.pending.append(Pending(at_count, "secondary", sec_index=sec_index,
                                    anchor=anchor_period, sec_code=code))

    # Observers

    @property
    def chip(self):
        return self.chip_count % self.length

    @property
    def period_count(self):
        return self.chip_count // self.length

    @property
    def carrier_phase(self):
        return self.carrier_total & MASK32

    @property
    def carrier_cycles(self):
        return self.carrier_total >> 32

    def sec_index_of(self, period):
        s_ref, q_ref = self.sec_ref
        return (s_ref + period - q_ref) % len(self.secondary)

    # Sample processing

    def run(self, i, q, first_count, epochs=(), on_dump=None):
        i = np.asarray(i, dtype=np.int32)
        q = np.asarray(q, dtype=np.int32)
        end = first_count + len(i)
        epochs = np.asarray(sorted(e for e in epochs if first_count <= e < end), dtype=np.int64)
        new_dumps = []
        new_meas = []
        if not self.active:
            return new_dumps, new_meas
        n = max(first_count, self.start_count)
        if n > self.next_count:
            raise ValueError("samples skipped between runs")
        n = max(n, self.next_count)
        while n < end and self.active:
            if self.stop_count is not None and n >= self.stop_count:
                self.active = False
                break
            if self.boundary_due:
                self._boundary(n, epochs, new_dumps, new_meas, on_dump)
            limit = min(end, n + SEGMENT_MAX)
            if self.stop_count is not None:
                limit = min(limit, self.stop_count)
            n = self._segment(i, q, first_count, n, limit, epochs, new_dumps, new_meas, on_dump)
            self.next_count = n
        if self.active and self.stop_count is not None and self.next_count >= self.stop_count:
            self.active = False
        return new_dumps, new_meas

    def _measure(self, count, chip_count, fraction, carrier_total, new_meas):
        meas = Measurement(self.number, self.gen, count, chip_count // self.length,
                           chip_count % self.length, fraction & MASK32, carrier_total & MASK32,
                           carrier_total >> 32, self.carrier_rate & MASK32, self.code_rate)
        self.measurements.append(meas)
        new_meas.append(meas)
        self._measured = count

    def _close(self, boundary, periods, short, new_dumps):
        samples = boundary - self.open.start
        dump = Dump(self.number, self.gen, self.seq, self.tag, periods, short,
                    samples > DUMP_MAX_SAMPLES, boundary, self.open.start, samples,
                    wrap_signed(self.open.acc, ACC_BITS), self.open.period)
        self.seq = (self.seq + 1) & 0xFFFF
        self.dumps.append(dump)
        new_dumps.append(dump)
        return dump

    def _closes_here(self, applying):
        if not self.open.whole:
            return (0, True)
        periods = self.open.boundaries + 1
        if periods >= self.dump_periods:
            return (periods, False)
        if any(p.source != "loop" for p in applying):
            return (periods, True)
        return None

    def _boundary(self, n, epochs, new_dumps, new_meas, on_dump):
        self.boundary_due = False
        if n in epochs and self._measured != n:
            self._measure(n, self.chip_count, self.fraction, self.carrier_total, new_meas)
        applying = [p for p in self.pending if p.arrival <= n]
        self.pending = [p for p in self.pending if p.arrival > n]
        closing = None if self.open.start == n else self._closes_here(applying)
        dump = None
        if closing is not None:
            dump = self._close(n, closing[0], closing[1], new_dumps)
            self.open = _Open(n, whole=True, period=self.period_count)
        elif self.open.start != n:
            self.open.boundaries += 1
        self._apply(n, applying)
        if dump is not None and on_dump is not None:
            on_dump(dump)

    def _apply(self, n, applying):
        commands = [p for p in applying if p.source == "command"]
        for p in applying:
            if p.source == "loop" and commands:
                continue
            if p.carrier_rate is not None:
                self.carrier_rate = to_signed32(p.carrier_rate)
            if p.code_rate is not None:
                self.code_rate = p.code_rate
            if p.spacing is not None:
                self.spacing = p.spacing
            if p.dump_periods is not None:
                self.dump_periods = p.dump_periods
            if p.sec_code is not None:
                self.secondary = p.sec_code
            if p.source == "secondary":
                self.sec_enabled = True
            if p.sec_index is not None:
                index = p.sec_index
                if p.anchor is not None:
                    index = (index + self.period_count - p.anchor) % len(self.secondary)
                self.sec_ref = (index, self.period_count)
            if p.tag is not None:
                self.tag = p.tag
        if applying:
            self.applied.append((n, applying))

    def _segment(self, i, q, first_count, n, limit, epochs, new_dumps, new_meas, on_dump):
        count = limit - n
        offset = np.arange(count, dtype=np.int64)
        phase = self.fraction + offset * self.code_rate
        chip_count = self.chip_count + (phase >> 32)
        length = self.length

        # Find boundaries and the first one that needs the slow path
        moved = np.empty(count, dtype=bool)
        moved[0] = False
        moved[1:] = chip_count[1:] != chip_count[:-1]
        boundaries = np.flatnonzero(moved & (chip_count % length == 0))
        closes = []
        cut = count
        whole = self.open.whole
        seen = self.open.boundaries
        first_pending = min((p.arrival for p in self.pending), default=None)
        for b in boundaries.tolist():
            if first_pending is not None and n + b >= first_pending:
                cut = b
                break
            if not whole or seen + 1 >= self.dump_periods:
                if on_dump is not None:
                    cut = b
                    break
                closes.append((b, 0 if not whole else seen + 1, not whole))
                whole = True
                seen = 0
            else:
                seen += 1
        count = cut
        offset = offset[:count]
        phase = phase[:count]
        chip_count = chip_count[:count]

        # Wipe off the carrier
        carrier = (self.carrier_total & MASK32) + offset * self.carrier_rate
        base = n - first_count
        wiped_i, wiped_q = wipe(i[base : base + count], q[base : base + count], carrier)

        # Correlate the five taps
        position = chip_count * 16 + ((phase & MASK32) >> 28)
        step = self.spacing + 1
        secondary = self.secondary if self.sec_enabled else None
        products = np.empty((10, count), dtype=np.int32)
        for t, j in enumerate(TAP_OFFSETS):
            bit = tap_bit(self.chips, position + j * step, secondary, self.sec_ref, self.boc)
            negate = bit.astype(bool)
            products[2 * t] = np.where(negate, -wiped_i, wiped_i)
            products[2 * t + 1] = np.where(negate, -wiped_q, wiped_q)

        # Latch measurements
        for e in epochs[(epochs >= n) & (epochs < n + count)].tolist():
            if e == self._measured:
                continue
            k = e - n
            self._measure(e, int(chip_count[k]), int(phase[k]) & MASK32,
                          (self.carrier_total & ~MASK32) + int(carrier[k]), new_meas)

        # Split the sums at dump closes
        edges = [c[0] for c in closes]
        if edges:
            sums = np.add.reduceat(products, [0] + edges, axis=1, dtype=np.int64)
        else:
            sums = products.sum(axis=1, dtype=np.int64)[:, None]
        for index, (b, periods, short) in enumerate(closes):
            self.open.acc += sums[:, index].reshape(5, 2)
            self._close(n + b, periods, short, new_dumps)
            self.open = _Open(n + b, whole=True, period=int(chip_count[b]) // length)
        self.open.acc += sums[:, -1].reshape(5, 2)
        self.open.boundaries = seen

        # Advance the NCOs
        total = self.fraction + count * self.code_rate
        last = int(chip_count[-1])
        self.chip_count += total >> 32
        self.fraction = total & MASK32
        self.carrier_total += count * self.carrier_rate
        self.boundary_due = self.chip_count != last and self.chip_count % length == 0
        return n + count
