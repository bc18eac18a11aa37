# Acquisition search model

from dataclasses import dataclass

import numpy as np

SNAPSHOT_RATE = 8.184e6
SEGMENT_SAMPLES = 8184
POINTS = 8192
SNAPSHOT_SAMPLES = 130_944
DECIMATION = 5


# Point n of segment s reads snapshot sample 8184 s + floor(1023 n / 1024)
def segment_index(segment):
    n = np.arange(POINTS, dtype=np.int64)
    return SEGMENT_SAMPLES * segment + (1023 * n) // 1024


def replica(chips, chips_per_ms):
    chips = np.asarray(chips, dtype=np.int64)
    n = np.arange(POINTS, dtype=np.int64)
    return 1.0 - 2.0 * chips[(n * chips_per_ms // POINTS) % len(chips)]


@dataclass
class AcqResult:
    peaks: list
    noise_floor: float
    cells: np.ndarray


# Keep a cell only if no stronger cell of its bin lies within one chip, circularly
def strongest_cells(cells, chips_per_ms, count=3):
    reach = int(np.ceil(POINTS / chips_per_ms)) - 1
    keep = np.ones_like(cells, dtype=bool)
    for shift in range(1, reach + 1):
        keep &= cells >= np.roll(cells, shift, axis=1)
        keep &= cells >= np.roll(cells, -shift, axis=1)
    bins, points = np.nonzero(keep)
    values = cells[bins, points]
    order = np.lexsort((points, bins, -values))[:count]
    return [(float(values[k]), int(points[k]), int(bins[k])) for k in order]


def search(snapshot, chips, chips_per_ms, first_bin_hz, step_hz, bins, coh=1, noncoh=1,
           rate=SNAPSHOT_RATE):
    snapshot = np.asarray(snapshot, dtype=np.complex128)
    if coh * noncoh > 16:
        raise ValueError("coh x noncoh must be at most 16")
    code_spectrum = np.conj(np.fft.fft(replica(chips, chips_per_ms)))
    cells = np.zeros((bins, POINTS))
    for b in range(bins):
        doppler = first_bin_hz + step_hz * b
        for group in range(noncoh):
            coherent = np.zeros(POINTS, dtype=np.complex128)
            for k in range(coh):
                index = segment_index(group * coh + k)
                wiped = snapshot[index] * np.exp(-2j * np.pi * doppler * index / rate)
                coherent += np.fft.ifft(np.fft.fft(wiped) * code_spectrum)
            cells[b] += np.abs(coherent) ** 2
    return AcqResult(strongest_cells(cells, chips_per_ms), float(cells[-1].mean()), cells)


# Approximate capture: the decimation filter is az_fe's and is not in the specification
def capture(i, q, lo_rate, scale=1.0):
    x = np.asarray(i, dtype=np.float64) + 1j * np.asarray(q, dtype=np.float64)
    n = np.arange(len(x))
    mixed = x * np.exp(-2j * np.pi * (lo_rate / 2**32) * n)
    usable = len(mixed) // DECIMATION * DECIMATION
    decimated = mixed[:usable].reshape(-1, DECIMATION).mean(axis=1)[:SNAPSHOT_SAMPLES]
    quantize = lambda v: np.clip(np.round(v * scale), -8, 7)
    return quantize(decimated.real) + 1j * quantize(decimated.imag)


# Fixed-point capture, transforms and search

CARRIER_COS = (14, 6, -6, -14, -14, -6, 6, 14)
CARRIER_SIN = (6, 14, 14, 6, -6, -14, -14, -6)
SNAPSHOT_HZ = 8_184_000
LOG2_POINTS = 13
SNAP_MIN = -8
SNAP_MAX = 7
WORD_BITS = 18
LINE_BITS = 20
TWIDDLE_SHIFT = 14
BOUND_SUM = 31
OPEN_EXPONENT = 15
OPEN_BOUND = 17
M32 = 0xFFFF_FFFF


def _round_shift(x, k):
    if k <= 0:
        return x << (-k) if k < 0 else x
    return (x + (1 << (k - 1))) >> k


def _saturate(x, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(x, -top - 1, top)


# Snapshot capture

def capture_exact(i, q, lo_rate, ms):
    """Snapshot of ms milliseconds from DC-removed input samples that start at the capture's
    first sample (invalid samples given as 0)."""
    count = 40_920 * ms
    i = np.asarray(i[:count], dtype=np.int64)
    q = np.asarray(q[:count], dtype=np.int64)
    if len(i) < count or len(q) < count:
        raise ValueError(f"a capture of {ms} ms needs {count} input samples")
    j = np.arange(count, dtype=np.int64)
    index = ((j * (lo_rate & M32)) & M32) >> 29
    cos = np.asarray(CARRIER_COS, dtype=np.int64)[index]
    sin = np.asarray(CARRIER_SIN, dtype=np.int64)[index]
    mixed_i = (i * cos + q * sin).reshape(-1, DECIMATION).sum(axis=1)
    mixed_q = (q * cos - i * sin).reshape(-1, DECIMATION).sum(axis=1)
    snap_i = np.clip((mixed_i + 16) >> 5, SNAP_MIN, SNAP_MAX)
    snap_q = np.clip((mixed_q + 16) >> 5, SNAP_MIN, SNAP_MAX)
    return snap_i.astype(np.int64), snap_q.astype(np.int64)


# Transforms

def bit_reverse(n, bits=LOG2_POINTS):
    n = np.asarray(n, dtype=np.int64)
    out = np.zeros_like(n)
    for b in range(bits):
        out |= ((n >> b) & 1) << (bits - 1 - b)
    return out


def _first_octant():
    k = np.arange(1025, dtype=np.float64)
    cos = np.floor(16384 * np.cos(2 * np.pi * k / POINTS) + 0.5).astype(np.int64)
    sin = np.floor(16384 * np.sin(2 * np.pi * k / POINTS) + 0.5).astype(np.int64)
    return cos, sin


TWIDDLE_COS, TWIDDLE_SIN = _first_octant()


def twiddle(m):
    """C(m) and S(m) of the transform's twiddle table, for m below 8,192."""
    m = np.asarray(m, dtype=np.int64)
    o = m // 1024
    r = m % 1024
    tc, ts = TWIDDLE_COS, TWIDDLE_SIN
    quadrant = o % 4
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                  [tc[r], ts[1024 - r], -ts[r]], -tc[1024 - r])
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                  [ts[r], tc[1024 - r], tc[r]], ts[1024 - r])
    sign = np.where(o >= 4, -1, 1)
    return sign * c, sign * s


def _bit(t, i):
    return (t >> i) & 1


def twiddle_exponent(p, inverse):
    """Exponent m of every position's twiddle after stage 2p."""
    t = np.arange(POINTS, dtype=np.int64)
    if not inverse:
        low = t % (1 << (13 - 2 * p))
        return low * (_bit(t, 14 - 2 * p) + 2 * _bit(t, 13 - 2 * p)) << (2 * p - 2)
    if p < 6:
        low = t % (1 << (2 * p))
        return low * (2 * _bit(t, 2 * p) + _bit(t, 2 * p + 1)) << (11 - 2 * p)
    return (t % 4096) * _bit(t, 12)


def smallest_bounds(re, im):
    """Smallest exponent e and part bound q that a frame keeps: B < 31 x 2^(12 + e) and every
    part in [-2^q, 2^q - 1]."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    total = int(np.abs(re).sum() + np.abs(im).sum())
    exponent = 0
    while total >= BOUND_SUM * (1 << (12 + exponent)):
        exponent += 1
    bound = 0
    for part in (re, im):
        low, high = int(part.min()), int(part.max())
        while low < -(1 << bound) or high > (1 << bound) - 1:
            bound += 1
    return exponent, bound


def bounds_broken(re, im, exponent, bound):
    """out_saturated_o of a frame: it breaks the sum bound or the part bound."""
    bound = min(bound, WORD_BITS - 1)
    total = int(np.abs(re).sum() + np.abs(im).sum())
    parts = np.concatenate([np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)])
    return bool(total >= BOUND_SUM * (1 << (12 + exponent))
                or parts.min() < -(1 << bound) or parts.max() > (1 << bound) - 1)


def transform(re, im, inverse=False, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """One frame of az_acqfft: the output words in output order and the frame exponent."""
    out_re, out_im, exponent, _ = transform_flagged(re, im, inverse, exponent, bound)
    return out_re, out_im, exponent


def transform_flagged(re, im, inverse=False, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """transform() and the frame's out_saturated_o."""
    out_re, out_im, flagged, _ = transform_traced(re, im, inverse, exponent, bound)
    return out_re, out_im, exponent, flagged


def transform_traced(re, im, inverse, exponent, bound):
    """Output words, the saturation flag, and whether any value actually saturated."""
    q = min(bound, WORD_BITS - 1)
    reach = exponent + WORD_BITS - 1 - q
    clipped = []

    def limit(value, bits):
        top = (1 << (bits - 1)) - 1
        clipped.append(bool(np.any(value > top) or np.any(value < -top - 1)))
        return np.clip(value, -top - 1, top)

    a_re = limit(np.asarray(re, dtype=np.int64) << (LINE_BITS - 1 - q), LINE_BITS)
    a_im = limit(np.asarray(im, dtype=np.int64) << (LINE_BITS - 1 - q), LINE_BITS)
    t = np.arange(POINTS, dtype=np.int64)
    shifted = 0
    for s in range(1, LOG2_POINTS + 1):
        b = s - 1 if inverse else LOG2_POINTS - s

        # Rotate by -j, or +j in the inverse, where the previous and this stage's bits are set
        if s % 2 == 0:
            previous = s - 2 if inverse else LOG2_POINTS + 1 - s
            rotate = (_bit(t, previous) & _bit(t, b)).astype(bool)
            r_re, r_im = a_re[rotate], a_im[rotate]
            if inverse:
                a_re[rotate], a_im[rotate] = -r_im, r_re
            else:
                a_re[rotate], a_im[rotate] = r_im, -r_re

        # Butterfly over bit b, then round by this stage's share of the scaling
        x_re = a_re.reshape(-1, 2, 1 << b)
        x_im = a_im.reshape(-1, 2, 1 << b)
        a_re = np.stack([x_re[:, 0] + x_re[:, 1], x_re[:, 0] - x_re[:, 1]], axis=1).reshape(-1)
        a_im = np.stack([x_im[:, 0] + x_im[:, 1], x_im[:, 0] - x_im[:, 1]], axis=1).reshape(-1)
        total = min(s + 1, reach)
        a_re = limit(_round_shift(a_re, total - shifted), LINE_BITS)
        a_im = limit(_round_shift(a_im, total - shifted), LINE_BITS)
        shifted = total

        # Twiddle after every second stage
        if s % 2 == 0 and s < LOG2_POINTS:
            c, d = twiddle(twiddle_exponent(s // 2, inverse))
            d = d if inverse else -d
            a_re, a_im = (limit(_round_shift(a_re * c - a_im * d, TWIDDLE_SHIFT), LINE_BITS),
                          limit(_round_shift(a_re * d + a_im * c, TWIDDLE_SHIFT), LINE_BITS))

    # Output words
    shift = exponent + LINE_BITS - 1 - q - shifted
    out_re = limit(_round_shift(a_re, shift), WORD_BITS)
    out_im = limit(_round_shift(a_im, shift), WORD_BITS)
    return out_re, out_im, bounds_broken(re, im, exponent, bound), any(clipped)


def fft_forward(re, im, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """Natural order in, bit-reversed order out."""
    return transform(re, im, False, exponent, bound)


def fft_inverse(re, im, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """Bit-reversed order in, natural order out, e^+j and no 1/8192."""
    return transform(re, im, True, exponent, bound)


# Search

DOPPLER_SCALE = 550_293_210
WIPE_GAIN = 64
REPLICA_AMPLITUDE = 65_536
PRODUCT_SHIFT = 9
PRODUCT_BITS = 18
SPECTRUM_BOUNDS = (13, 17)
SEGMENT_BOUNDS = (14, 17)
PRODUCT_BOUNDS = (7, 17)
PRODUCT_EXPONENT = 26
COHERENT_BITS = 22
RECORD_SHIFT = 24
SUPPRESS_MAX = 31
MIN_CHIPS_PER_MS = 256
STATUS_DONE = 0
STATUS_REJECTED = 1
STATUS_FE_RESET = 2
STATUS_DISCONTINUITY = 3
SATURATED_MAX = 0xFFFF


def _table(function):
    k = np.arange(64, dtype=np.float64)
    return np.floor(127 * function(2 * np.pi * k / 64) + 0.5).astype(np.int64)


WIPE_COS = _table(np.cos)
WIPE_SIN = _table(np.sin)


def bin_hz(first_bin_hz, step_hz, b):
    hz = (first_bin_hz + b * step_hz) & M32
    return hz - (1 << 32) if hz >> 31 else hz


def doppler_rate(hz):
    """Wipe-off phase step per snapshot sample, cycles x 2^32."""
    return ((int(hz) * DOPPLER_SCALE) >> 20) & M32


def wipe_segment(snap_i, snap_q, segment, hz):
    index = segment_index(segment)
    k = ((index * doppler_rate(hz)) & M32) >> 26
    cos = WIPE_COS[k]
    sin = WIPE_SIN[k]
    i = np.asarray(snap_i, dtype=np.int64)[index]
    q = np.asarray(snap_q, dtype=np.int64)[index]
    return WIPE_GAIN * (i * cos + q * sin), WIPE_GAIN * (q * cos - i * sin)


def replica_points(chips, chips_per_ms):
    chips = np.asarray(chips, dtype=np.int64)
    n = np.arange(POINTS, dtype=np.int64)
    return REPLICA_AMPLITUDE * (1 - 2 * chips[(n * chips_per_ms // POINTS) % len(chips)])


def code_spectrum(chips, chips_per_ms):
    re, im, exponent, _ = code_spectrum_flagged(chips, chips_per_ms)
    return re, im, exponent


def code_spectrum_flagged(chips, chips_per_ms):
    points = replica_points(chips, chips_per_ms)
    return transform_flagged(points, np.zeros_like(points), False, *SPECTRUM_BOUNDS)


def correlate_segment(snap_i, snap_q, segment, hz, spectrum):
    """Circular correlation of one segment in natural point order, with its exponent x."""
    out_re, out_im, exponent, _ = correlate_segment_flagged(snap_i, snap_q, segment, hz, spectrum)
    return out_re, out_im, exponent


def product_clipped(product):
    """Whether a part of round(P, 9) lies outside the 18-bit range of Z."""
    top = (1 << (PRODUCT_BITS - 1)) - 1
    rounded = _round_shift(product, PRODUCT_SHIFT)
    return bool(np.any(rounded > top) or np.any(rounded < -top - 1))


def correlate_segment_flagged(snap_i, snap_q, segment, hz, spectrum):
    """correlate_segment() and 1 when the segment counts as a saturated frame, else 0."""
    code_re, code_im, code_exp = spectrum[:3]
    data_re, data_im, data_exp, data_flag = transform_flagged(
        *wipe_segment(snap_i, snap_q, segment, hz), False, *SEGMENT_BOUNDS)
    product_re = data_re * code_re + data_im * code_im
    product_im = data_im * code_re - data_re * code_im
    z_re = _saturate(_round_shift(product_re, PRODUCT_SHIFT), PRODUCT_BITS)
    z_im = _saturate(_round_shift(product_im, PRODUCT_SHIFT), PRODUCT_BITS)
    clipped = product_clipped(product_re) or product_clipped(product_im)
    out_re, out_im, out_exp, out_flag = transform_flagged(z_re, z_im, True, *PRODUCT_BOUNDS)

    # Count the segment once, whichever of its values saturated
    counted = bool(data_flag) or clipped or bool(out_flag)
    return (out_re, out_im, data_exp + code_exp + out_exp - PRODUCT_EXPONENT, int(counted))


def coherent_power(g_re, g_im, exponent, coh):
    """Power of a coherent group in units of 2^24, unsigned 32-bit."""
    k_c = (coh - 1).bit_length()
    shift = 2 * (exponent + k_c) - RECORD_SHIFT
    h_re = _round_shift(g_re, k_c)
    h_im = _round_shift(g_im, k_c)
    m = h_re * h_re + h_im * h_im
    if shift >= 0:
        return np.minimum(m << shift, M32)
    return _round_shift(m, -shift)


def search_bin(snap_i, snap_q, hz, spectrum, coh, noncoh):
    """Cell values of one bin (unsigned 32-bit, saturated)."""
    return search_bin_flagged(snap_i, snap_q, hz, spectrum, coh, noncoh)[0]


def search_bin_flagged(snap_i, snap_q, hz, spectrum, coh, noncoh):
    """search_bin() and the number of the bin's segments counted as saturated."""
    cells = np.zeros(POINTS, dtype=np.int64)
    flagged = 0
    for group in range(noncoh):
        g_re, g_im, g_exp, flags = correlate_segment_flagged(snap_i, snap_q, group * coh, hz,
                                                             spectrum)
        flagged += flags
        for k in range(1, coh):
            y_re, y_im, x, flags = correlate_segment_flagged(snap_i, snap_q, group * coh + k, hz,
                                                             spectrum)
            flagged += flags
            t = max(g_exp, x)
            g_re = _saturate(_round_shift(g_re, t - g_exp) + _round_shift(y_re, t - x),
                             COHERENT_BITS)
            g_im = _saturate(_round_shift(g_im, t - g_exp) + _round_shift(y_im, t - x),
                             COHERENT_BITS)
            g_exp = t
        cells = np.minimum(cells + coherent_power(g_re, g_im, g_exp, coh), M32)
    return cells, flagged


def peak_cells(cells, chips_per_ms, count=3):
    """Three strongest cells as (value, point, bin). A cell counts unless a cell of its bin at
    1 to 31 points, less than one chip away circularly, is larger. Equal values rank by bin,
    then point."""
    cells = np.asarray(cells, dtype=np.int64)
    reach = min(SUPPRESS_MAX, -(-POINTS // chips_per_ms) - 1)
    keep = np.ones_like(cells, dtype=bool)
    for shift in range(1, reach + 1):
        keep &= cells >= np.roll(cells, shift, axis=1)
        keep &= cells >= np.roll(cells, -shift, axis=1)
    bins, points = np.nonzero(keep)
    values = cells[bins, points]
    order = np.lexsort((points, bins, -values))[:count]
    peaks = [(int(values[k]), int(points[k]), int(bins[k])) for k in order]
    return peaks + [(0, 0, 0)] * (count - len(peaks))


@dataclass
class ExactResult:
    peaks: list
    noise_floor: int
    cells: np.ndarray
    saturated_frames: int = 0


def search_exact(snap_i, snap_q, chips, chips_per_ms, first_bin_hz, step_hz, bins, coh=1,
                 noncoh=1, spectrum_pass=True):
    """Search of a held snapshot. Saturated frames count the spectrum frame only when the
    spectrum pass runs (a cache miss)."""
    if coh * noncoh > 16 or len(snap_i) < SEGMENT_SAMPLES * coh * noncoh:
        raise ValueError("the snapshot is shorter than coh x noncoh milliseconds")
    spectrum = code_spectrum_flagged(chips, chips_per_ms)
    flagged = int(spectrum[3]) if spectrum_pass else 0
    rows = []
    for b in range(bins):
        cells, flags = search_bin_flagged(snap_i, snap_q, bin_hz(first_bin_hz, step_hz, b),
                                          spectrum, coh, noncoh)
        rows.append(cells)
        flagged += flags
    cells = np.stack(rows)
    noise = int(cells[-1].sum()) >> LOG2_POINTS
    return ExactResult(peak_cells(cells, chips_per_ms), noise, cells,
                       min(flagged, SATURATED_MAX))


# Acquisition records

def job_record(job_id, status, bins, coh, noncoh, snapshot_count, first_bin_hz, result=None,
               ring_seq=0, invalid_samples=0):
    from .records import AcqRecord
    if result is None:
        peaks, noise, saturated = [(0, 0, 0)] * 3, 0, 0
    else:
        peaks, noise, saturated = result.peaks, result.noise_floor, result.saturated_frames
    return AcqRecord(ring_seq, job_id, status, bins, coh, noncoh, snapshot_count, noise,
                     list(peaks), first_bin_hz, invalid_samples, saturated)


@dataclass
class Snapshot:
    band: int
    first_count: int
    ms: int
    i: np.ndarray
    q: np.ndarray
    invalid_samples: int = 0


def invalid_count(valid, ms):
    """Input samples of a capture of ms milliseconds with the front end's valid bit low."""
    valid = np.asarray(valid)[:40_920 * ms]
    return min(int(np.count_nonzero(valid == 0)), M32)


SPECTRUM_ENTRIES = 2


class AcqEngine:
    """Jobs in queue order against one held snapshot and a cache of two code spectra."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.snapshot = None
        self.spectra = [None] * SPECTRUM_ENTRIES
        self.last_entry = None

    def capture(self, band, first_count, i, q, lo_rate, ms, valid=None):
        """The snapshot of a capture that completed; valid gives the front end's valid bit of
        each input sample (all valid when None)."""
        snap_i, snap_q = capture_exact(i, q, lo_rate, ms)
        invalid = 0 if valid is None else invalid_count(valid, ms)
        self.snapshot = Snapshot(band, first_count, ms, snap_i, snap_q, invalid)
        return self.snapshot

    def front_end_reset(self, job_id, bins, coh, noncoh, first_bin_hz, ring_seq=0):
        """Record of a capturing job ended by a front-end reset. The held snapshot is gone."""
        return self._capture_ended(STATUS_FE_RESET, job_id, bins, coh, noncoh, first_bin_hz,
                                   ring_seq)

    def sample_discontinuity(self, job_id, bins, coh, noncoh, first_bin_hz, ring_seq=0):
        """Record of a capturing job ended by a sample discontinuity (the front-end FIFO empty at
        a slot or full at a push). The held snapshot is gone."""
        return self._capture_ended(STATUS_DISCONTINUITY, job_id, bins, coh, noncoh, first_bin_hz,
                                   ring_seq)

    def _capture_ended(self, status, job_id, bins, coh, noncoh, first_bin_hz, ring_seq):
        self.snapshot = None
        return job_record(job_id, status, bins, coh, noncoh, 0, first_bin_hz, None, ring_seq)

    def code_ram_written(self):
        """A code RAM write drops the cached spectra of Weil and memory codes. A write that
        overlaps a job's spectrum pass drops that job's entry too, so call this after run() or
        spectrum_lookup() for such a job, as well as before any job that starts after the write."""
        self.spectra = [None if entry is not None and entry[1] else entry
                        for entry in self.spectra]

    def spectrum_lookup(self, tag, in_code_ram=False):
        """True when the job's spectrum pass runs (a miss). A miss fills the lower invalid entry,
        else the entry that the last searched job did not use."""
        for k, entry in enumerate(self.spectra):
            if entry is not None and entry[0] == tag:
                self.last_entry = k
                return False
        empty = [k for k, entry in enumerate(self.spectra) if entry is None]
        if empty:
            k = empty[0]
        else:
            k = 1 - self.last_entry if self.last_entry is not None else 0
        self.spectra[k] = (tag, in_code_ram)
        self.last_entry = k
        return True

    def run(self, job_id, band, coh, noncoh, first_bin_hz, step_hz, bins, chips, chips_per_ms,
            ring_seq=0, code_tag=None, in_code_ram=False, written_in_pass=False):
        """Record of the next job. code_tag names the code definition for the spectrum cache
        (the chips when None). written_in_pass tells that a code RAM write overlapped the job's
        search, which leaves no Weil or memory entry behind."""
        snap = self.snapshot
        if snap is None or snap.band != band or snap.ms < coh * noncoh:
            count, invalid = (0, 0) if snap is None else (snap.first_count, snap.invalid_samples)
            return job_record(job_id, STATUS_REJECTED, bins, coh, noncoh, count, first_bin_hz,
                              None, ring_seq, invalid)
        if code_tag is None:
            code_tag = bytes(np.asarray(chips, dtype=np.uint8))
        miss = self.spectrum_lookup((code_tag, chips_per_ms), in_code_ram)
        if written_in_pass:
            self.code_ram_written()
        result = search_exact(snap.i, snap.q, chips, chips_per_ms, first_bin_hz, step_hz, bins,
                              coh, noncoh, spectrum_pass=miss)
        return job_record(job_id, STATUS_DONE, bins, coh, noncoh, snap.first_count, first_bin_hz,
                          result, ring_seq, snap.invalid_samples)
