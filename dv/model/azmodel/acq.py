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
