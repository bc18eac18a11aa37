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


# Measure Pd at the true cell against the noncentral chi-square law. The code starts on
# point 0 and the Doppler sits on the bin, so no straddle or scalloping loss enters.
def test_detection_within_1_db_of_theory():
    from scipy import stats
    rng = np.random.default_rng(31)
    chips = codes.code_chips(codes.gps_ca(9))
    noncoh, pfa, trials = 4, 1e-3, 120
    samples = acq.SEGMENT_SAMPLES * noncoh
    threshold = stats.chi2.isf(pfa, 2 * noncoh)
    levels = (33.0, 35.0, 37.0)
    checked = 0
    for cn0 in levels:
        detected = 0
        for _ in range(trials):
            i, q = frontend.signal(rng, samples, chips, fs=acq.SNAPSHOT_RATE, chip_rate=1.023e6,
                                   doppler_hz=0.0, code_phase_chips=0.0, cn0_dbhz=cn0)
            result = acq.search(i + 1j * q, chips, 1023, 0, 500, 1, coh=1, noncoh=noncoh)
            scale = result.noise_floor / noncoh / 2
            detected += result.cells[0, 0] / scale > threshold
        measured = detected / trials
        predicted = lambda level: stats.ncx2.sf(
            threshold, 2 * noncoh,
            noncoh * 2 * 10 ** (level / 10) * 8192**2 / (8208 * acq.SNAPSHOT_RATE))
        grid = np.linspace(cn0 - 4, cn0 + 4, 801)
        curve = np.array([predicted(g) for g in grid])
        equivalent = float(np.interp(measured, curve, grid))
        print(f"{cn0} dB-Hz: Pd {measured:.2f} measured, {predicted(cn0):.2f} predicted, "
              f"{equivalent - cn0:+.2f} dB")
        if 0.05 < measured < 0.95:
            assert abs(equivalent - cn0) <= 1.0
            checked += 1
    assert checked >= 2
