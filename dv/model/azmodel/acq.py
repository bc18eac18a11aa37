# Acquisition search model

from dataclasses import dataclass
from functools import lru_cache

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


# Fixed-point acquisition
#
# The functions below follow the bit-exact rules of the Acquisition section of the
# specification. Each choice that the transform and search arithmetic subsections fix is held in
# AcqArithmetic, so that one place follows the text.

CARRIER_COS = (14, 6, -6, -14, -14, -6, 6, 14)
CARRIER_SIN = (6, 14, 14, 6, -6, -14, -14, -6)
SNAPSHOT_HZ = 8_184_000
LOG2_POINTS = 13
SNAP_MIN = -8
SNAP_MAX = 7
M32 = 0xFFFF_FFFF


@dataclass(frozen=True)
class AcqArithmetic:
    word: int = 16
    exponent: int = 5
    twiddle_fraction: int = 14


ARITH = AcqArithmetic()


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


@lru_cache(maxsize=4)
def twiddle_table(arith=ARITH):
    """Twiddles w(k) = exp(-2 pi j k / 8192), rounded to the nearest step of 2^-fraction."""
    k = np.arange(POINTS, dtype=np.float64)
    scale = 1 << arith.twiddle_fraction
    re = np.floor(np.cos(2 * np.pi * k / POINTS) * scale + 0.5).astype(np.int64)
    im = np.floor(-np.sin(2 * np.pi * k / POINTS) * scale + 0.5).astype(np.int64)
    return re, im


def _twiddle(re, im, k, inverse, arith):
    table_re, table_im = twiddle_table(arith)
    wr = table_re[k % POINTS]
    wi = table_im[k % POINTS]
    if inverse:
        wi = -wi
    f = arith.twiddle_fraction
    return _round_shift(re * wr - im * wi, f), _round_shift(re * wi + im * wr, f)


def _block_scale(re, im, exponent, arith):
    """Shift a whole stage output right, with rounding, until it fits the word."""
    top = (1 << (arith.word - 1)) - 1
    shift = 0
    while True:
        r = _round_shift(re, shift)
        i = _round_shift(im, shift)
        if max(int(np.abs(r).max(initial=0)), int(np.abs(i).max(initial=0))) <= top:
            return r, i, exponent + shift
        shift += 1


def _times_j(re, im, sign):
    return (-im, re) if sign > 0 else (im, -re)


def fft_forward(re, im, arith=ARITH):
    """Forward transform: natural order in, bit-reversed order out, with the block exponent."""
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    exponent = 0
    size = POINTS
    while size >= 4:
        quarter = size // 4
        x_re = re.reshape(-1, 4, quarter)
        x_im = im.reshape(-1, 4, quarter)

        # Butterfly over half frames
        b_re = np.concatenate([x_re[:, :2] + x_re[:, 2:], x_re[:, :2] - x_re[:, 2:]], axis=1)
        b_im = np.concatenate([x_im[:, :2] + x_im[:, 2:], x_im[:, :2] - x_im[:, 2:]], axis=1)
        b_re, b_im, exponent = _block_scale(b_re, b_im, exponent, arith)

        # Butterfly over quarter frames, -j on the odd half
        r3, i3 = _times_j(b_re[:, 3], b_im[:, 3], -1)
        h_re = np.stack([b_re[:, 0] + b_re[:, 1], b_re[:, 0] - b_re[:, 1],
                         b_re[:, 2] + r3, b_re[:, 2] - r3], axis=1)
        h_im = np.stack([b_im[:, 0] + b_im[:, 1], b_im[:, 0] - b_im[:, 1],
                         b_im[:, 2] + i3, b_im[:, 2] - i3], axis=1)
        h_re, h_im, exponent = _block_scale(h_re, h_im, exponent, arith)

        # Twiddle W_size^(n (k1 + 2 k2)) in steps of 8192 / size
        if size > 4:
            n = np.arange(quarter, dtype=np.int64)
            step = POINTS // size
            for block, power in ((1, 2), (2, 1), (3, 3)):
                h_re[:, block], h_im[:, block] = _twiddle(h_re[:, block], h_im[:, block],
                                                          n * power * step, False, arith)
            h_re, h_im, exponent = _block_scale(h_re, h_im, exponent, arith)
        re = h_re.reshape(-1)
        im = h_im.reshape(-1)
        size = quarter

    # Final radix-2 stage for the odd stage count
    if size == 2:
        x_re = re.reshape(-1, 2)
        x_im = im.reshape(-1, 2)
        re = np.stack([x_re[:, 0] + x_re[:, 1], x_re[:, 0] - x_re[:, 1]], axis=1).reshape(-1)
        im = np.stack([x_im[:, 0] + x_im[:, 1], x_im[:, 0] - x_im[:, 1]], axis=1).reshape(-1)
        re, im, exponent = _block_scale(re, im, exponent, arith)
    return re, im, exponent


def fft_inverse(re, im, arith=ARITH):
    """Inverse transform (e^+j, no 1/N): bit-reversed order in, natural order out."""
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    exponent = 0

    # First radix-2 stage for the odd stage count
    x_re = re.reshape(-1, 2)
    x_im = im.reshape(-1, 2)
    re = np.stack([x_re[:, 0] + x_re[:, 1], x_re[:, 0] - x_re[:, 1]], axis=1).reshape(-1)
    im = np.stack([x_im[:, 0] + x_im[:, 1], x_im[:, 0] - x_im[:, 1]], axis=1).reshape(-1)
    re, im, exponent = _block_scale(re, im, exponent, arith)

    size = 8
    while size <= POINTS:
        quarter = size // 4
        h_re = re.reshape(-1, 4, quarter).copy()
        h_im = im.reshape(-1, 4, quarter).copy()

        # Twiddle W_size^-(n (k1 + 2 k2)) in steps of 8192 / size
        n = np.arange(quarter, dtype=np.int64)
        step = POINTS // size
        for block, power in ((1, 2), (2, 1), (3, 3)):
            h_re[:, block], h_im[:, block] = _twiddle(h_re[:, block], h_im[:, block],
                                                      n * power * step, True, arith)
        h_re, h_im, exponent = _block_scale(h_re, h_im, exponent, arith)

        # Butterfly over quarter frames, +j on the odd half
        d_re, d_im = _times_j(h_re[:, 2] - h_re[:, 3], h_im[:, 2] - h_im[:, 3], 1)
        b_re = np.stack([h_re[:, 0] + h_re[:, 1], h_re[:, 0] - h_re[:, 1],
                         h_re[:, 2] + h_re[:, 3], d_re], axis=1)
        b_im = np.stack([h_im[:, 0] + h_im[:, 1], h_im[:, 0] - h_im[:, 1],
                         h_im[:, 2] + h_im[:, 3], d_im], axis=1)
        b_re, b_im, exponent = _block_scale(b_re, b_im, exponent, arith)

        # Butterfly over half frames
        x_re = np.concatenate([b_re[:, :2] + b_re[:, 2:], b_re[:, :2] - b_re[:, 2:]], axis=1)
        x_im = np.concatenate([b_im[:, :2] + b_im[:, 2:], b_im[:, :2] - b_im[:, 2:]], axis=1)
        x_re, x_im, exponent = _block_scale(x_re, x_im, exponent, arith)
        re = x_re.reshape(-1)
        im = x_im.reshape(-1)
        size *= 4
    return re, im, exponent


# Search

DOPPLER_SCALE = 550_293_210
WIPE_GAIN = 16
REPLICA_AMPLITUDE = 16_384
PRODUCT_SHIFT = 16
COHERENT_BITS = 20
RECORD_SHIFT = 24
SUPPRESS_MAX = 15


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


def code_spectrum(chips, chips_per_ms, arith=ARITH):
    points = replica_points(chips, chips_per_ms)
    return fft_forward(points, np.zeros_like(points), arith)


def correlate_segment(snap_i, snap_q, segment, hz, spectrum, arith=ARITH):
    """Circular correlation of one segment in natural point order, with its exponent x."""
    code_re, code_im, code_exp = spectrum
    data_re, data_im, data_exp = fft_forward(*wipe_segment(snap_i, snap_q, segment, hz), arith)
    product_re = data_re * code_re + data_im * code_im
    product_im = data_im * code_re - data_re * code_im
    z_re = _saturate(_round_shift(product_re, PRODUCT_SHIFT), 16)
    z_im = _saturate(_round_shift(product_im, PRODUCT_SHIFT), 16)
    out_re, out_im, out_exp = fft_inverse(z_re, z_im, arith)
    return out_re, out_im, data_exp + code_exp + out_exp - 15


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


def search_bin(snap_i, snap_q, hz, spectrum, coh, noncoh, arith=ARITH):
    """Cell values of one bin (unsigned 32-bit, saturated)."""
    cells = np.zeros(POINTS, dtype=np.int64)
    for group in range(noncoh):
        g_re, g_im, g_exp = correlate_segment(snap_i, snap_q, group * coh, hz, spectrum, arith)
        for k in range(1, coh):
            y_re, y_im, x = correlate_segment(snap_i, snap_q, group * coh + k, hz, spectrum,
                                              arith)
            t = max(g_exp, x)
            g_re = _saturate(_round_shift(g_re, t - g_exp) + _round_shift(y_re, t - x),
                             COHERENT_BITS)
            g_im = _saturate(_round_shift(g_im, t - g_exp) + _round_shift(y_im, t - x),
                             COHERENT_BITS)
            g_exp = t
        cells = np.minimum(cells + coherent_power(g_re, g_im, g_exp, coh), M32)
    return cells


def peak_cells(cells, chips_per_ms, count=3):
    """Three strongest cells as (value, point, bin). A cell counts unless a cell of its bin at
    1 to 15 points, less than one chip away circularly, is larger. Equal values rank by bin,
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


def search_exact(snap_i, snap_q, chips, chips_per_ms, first_bin_hz, step_hz, bins, coh=1,
                 noncoh=1, arith=ARITH):
    if coh * noncoh > 16 or len(snap_i) < SEGMENT_SAMPLES * coh * noncoh:
        raise ValueError("the snapshot is shorter than coh x noncoh milliseconds")
    spectrum = code_spectrum(chips, chips_per_ms, arith)
    cells = np.stack([search_bin(snap_i, snap_q, bin_hz(first_bin_hz, step_hz, b), spectrum, coh,
                                 noncoh, arith) for b in range(bins)])
    noise = int(cells[-1].sum()) >> LOG2_POINTS
    return ExactResult(peak_cells(cells, chips_per_ms), noise, cells)


# Acquisition records

def job_record(job_id, status, bins, coh, noncoh, snapshot_count, first_bin_hz, result=None,
               ring_seq=0):
    from .records import AcqRecord
    if result is None:
        peaks, noise = [(0, 0, 0)] * 3, 0
    else:
        peaks, noise = result.peaks, result.noise_floor
    return AcqRecord(ring_seq, job_id, status, bins, coh, noncoh, snapshot_count, noise,
                     list(peaks), first_bin_hz)


@dataclass
class Snapshot:
    band: int
    first_count: int
    ms: int
    i: np.ndarray
    q: np.ndarray


class AcqEngine:
    """Jobs in queue order against one held snapshot."""

    def __init__(self, arith=ARITH):
        self.arith = arith
        self.snapshot = None

    def reset(self):
        self.snapshot = None

    def capture(self, band, first_count, i, q, lo_rate, ms):
        snap_i, snap_q = capture_exact(i, q, lo_rate, ms)
        self.snapshot = Snapshot(band, first_count, ms, snap_i, snap_q)
        return self.snapshot

    def run(self, job_id, band, coh, noncoh, first_bin_hz, step_hz, bins, chips, chips_per_ms,
            ring_seq=0):
        snap = self.snapshot
        if snap is None or snap.band != band or snap.ms < coh * noncoh:
            count = 0 if snap is None else snap.first_count
            return job_record(job_id, 1, bins, coh, noncoh, count, first_bin_hz, None, ring_seq)
        result = search_exact(snap.i, snap.q, chips, chips_per_ms, first_bin_hz, step_hz, bins,
                              coh, noncoh, self.arith)
        return job_record(job_id, 0, bins, coh, noncoh, snap.first_count, first_bin_hz, result,
                          ring_seq)
