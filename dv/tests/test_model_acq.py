# Acquisition search model tests

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import acq, codes, frontend


def test_finds_code_phase_and_doppler():
    rng = np.random.default_rng(12)
    chips = codes.code_chips(codes.gps_ca(5))
    i, q = frontend.signal(rng, acq.SNAPSHOT_SAMPLES, chips, fs=acq.SNAPSHOT_RATE,
                           chip_rate=1.023e6, doppler_hz=1250.0, code_phase_chips=923.0,
                           cn0_dbhz=44.0)
    result = acq.search(i + 1j * q, chips, 1023, -5000, 250, 41, coh=1, noncoh=4)
    value, point, bin_index = result.peaks[0]
    expected = 100 * 8192 / 1023
    assert bin_index == 25 and abs(point - expected) <= 1.5
    assert value > 10 * result.noise_floor
    assert all(abs(p - point) <= 1 and abs(b - 25) == 1 for _, p, b in result.peaks[1:])
    print(f"peak at point {point} (chip 0 at {expected:.1f}), bin {bin_index}, "
          f"{value / result.noise_floor:.0f} times the noise floor")


def test_segment_points_and_replica():
    index = acq.segment_index(2)
    assert index[0] == 16368 and index[1023] == 16368 + 1022 and index[1024] == 16368 + 1023
    assert index[-1] == 16368 + 8183
    rep = acq.replica(np.array([0, 1, 1]), 3)
    assert rep[0] == 1 and rep[2731] == -1 and rep[-1] == -1


def test_one_chip_exclusion():
    cells = np.zeros((2, acq.POINTS))
    cells[0, 100] = 10
    cells[0, 108] = 9
    cells[0, 109] = 8
    cells[1, 8190] = 7
    cells[1, 5] = 6
    cells[1, 4000] = 5
    peaks = acq.strongest_cells(cells, 1023)
    assert peaks == [(10.0, 100, 0), (7.0, 8190, 1), (5.0, 4000, 1)]
    print("cells within one chip of a stronger cell of the same bin do not count")
