# Acquisition search model tests

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import acq, codes, commands, frontend, records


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


# Fixed-point model

def _snr_db(reference, measured):
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(measured - reference) ** 2))


# Conjugate product of a strong signal's spectrum and its code spectrum, in natural order
def _correlation_product(rng, chips, order):
    i, q = frontend.signal(rng, 40_920, chips, doppler_hz=0.0, code_phase_chips=77.0,
                           cn0_dbhz=55.0)
    wiped = acq.wipe_segment(*acq.capture_exact(i, q, 0, 1), 0, 0)
    data_re, data_im, _, _ = acq.transform_flagged(*wiped, False, *acq.SEGMENT_BOUNDS)
    code_re, code_im, _ = acq.code_spectrum(chips, 1023)
    re = acq._saturate(acq._round_shift(data_re * code_re + data_im * code_im, acq.PRODUCT_SHIFT),
                       acq.PRODUCT_BITS)
    im = acq._saturate(acq._round_shift(data_im * code_re - data_re * code_im, acq.PRODUCT_SHIFT),
                       acq.PRODUCT_BITS)
    return re[order], im[order]


def test_transforms_against_numpy_55_db():
    rng = np.random.default_rng(55)
    order = acq.bit_reverse(np.arange(acq.POINTS))
    chips = codes.code_chips(codes.gps_ca(3))
    i, q = frontend.signal(rng, 40_920, chips, doppler_hz=2200.0, code_phase_chips=512.5,
                           cn0_dbhz=45.0)
    wiped = acq.wipe_segment(*acq.capture_exact(i, q, 0, 1), 0, 2000)
    n = np.arange(acq.POINTS)
    tone = 100_000 * np.exp(2j * np.pi * 1234.56 * n / acq.POINTS)
    inputs = {
        "full-scale noise": (rng.integers(-131072, 131072, acq.POINTS),
                             rng.integers(-131072, 131072, acq.POINTS)),
        "noise at 1/256 scale": (rng.integers(-512, 512, acq.POINTS),
                                 rng.integers(-512, 512, acq.POINTS)),
        "tone": (np.round(tone.real), np.round(tone.imag)),
        "wiped snapshot segment": wiped,
        "code replica": (acq.replica_points(chips, 1023),
                         np.zeros(acq.POINTS, dtype=np.int64)),
        "correlation product": _correlation_product(rng, chips, order),
    }
    for name, (re, im) in inputs.items():
        re = np.asarray(re, dtype=np.int64)
        im = np.asarray(im, dtype=np.int64)
        x = re + 1j * im
        e, q = acq.smallest_bounds(re, im)
        out_re, out_im, flagged, clipped = acq.transform_traced(re, im, False, e, q)
        forward = _snr_db(np.fft.fft(x)[order], (out_re + 1j * out_im) * 2.0**e)
        assert not flagged and not clipped
        out_re, out_im, flagged, clipped = acq.transform_traced(re[order], im[order], True, e, q)
        inverse = _snr_db(np.fft.ifft(x) * acq.POINTS, (out_re + 1j * out_im) * 2.0**e)
        assert not flagged and not clipped
        print(f"{name} (e {e}, q {q}): forward {forward:.1f} dB, inverse {inverse:.1f} dB")
        assert forward >= 55.0 and inverse >= 55.0


def test_transform_bounds_and_flag():
    zeros = np.zeros(acq.POINTS, dtype=np.int64)
    impulse = zeros.copy()
    impulse[0] = 32767
    assert acq.smallest_bounds(impulse, zeros) == (0, 15)
    re, im, exponent = acq.fft_forward(impulse, zeros, 0, 15)
    assert exponent == 0 and np.all(re == 32767) and np.all(im == 0)
    flat = np.full(acq.POINTS, 32767, dtype=np.int64)
    assert acq.smallest_bounds(flat, zeros) == (12, 15)
    re, im, exponent = acq.fft_forward(flat, zeros, 12, 15)
    assert exponent == 12 and re[0] == 65534 and np.all(re[1:] == 0) and np.all(im == 0)

    # The exponent and bound that the specification gives for its example frames
    replica = acq.replica_points(codes.code_chips(codes.gps_ca(4)), 1023)
    assert acq.smallest_bounds(replica, zeros) == (13, 17)
    assert acq.smallest_bounds(np.full(acq.POINTS, 131071), np.full(acq.POINTS, -131072)) == (15, 17)
    assert acq.smallest_bounds(zeros, zeros) == (0, 0)

    # The output exponent is the one given, and the open ports hold for every frame
    rng = np.random.default_rng(7)
    for _ in range(3):
        re = rng.integers(-131072, 131072, acq.POINTS)
        im = rng.integers(-131072, 131072, acq.POINTS)
        e, q = acq.smallest_bounds(re, im)
        for inverse in (False, True):
            out_re, out_im, flagged, clipped = acq.transform_traced(re, im, inverse, 15, 17)
            assert not flagged and not clipped
            assert max(np.abs(out_re).max(), np.abs(out_im).max()) <= 131072
            assert acq.transform(re, im, inverse, e, q)[2] == e

    # A frame that breaks either bound is flagged; the flag comes from the input alone
    tone = np.round(100_000 * np.cos(2 * np.pi * 17 * np.arange(acq.POINTS) / acq.POINTS))
    tone = tone.astype(np.int64)
    e, q = acq.smallest_bounds(tone, zeros)
    assert not acq.bounds_broken(tone, zeros, e, q)
    assert acq.bounds_broken(tone, zeros, e - 1, q) and acq.bounds_broken(tone, zeros, e, q - 1)
    _, _, _, flagged = acq.transform_flagged(tone, zeros, False, e - 3, q)
    _, _, flagged_again, clipped = acq.transform_traced(tone, zeros, False, e - 3, q)
    assert flagged and flagged_again and clipped
    assert acq.transform_traced(impulse, zeros, False, 0, 14)[2:] == (True, True)
    print("exponents and bounds as specified; a frame is flagged exactly when it breaks a bound")


def test_search_bounds_hold():
    # Worst-case wiped point and product frame against the bounds the search gives its frames
    widest = int(np.max(np.abs(acq.WIPE_COS) + np.abs(acq.WIPE_SIN)))
    assert widest == 180
    part = acq.WIPE_GAIN * 8 * widest
    e, q = acq.SEGMENT_BOUNDS
    assert part <= (1 << q) - 1 and acq.POINTS * 2 * part < acq.BOUND_SUM << (12 + e)
    replica = acq.replica_points(codes.code_chips(codes.gps_ca(6)), 1023)
    assert acq.smallest_bounds(replica, np.zeros_like(replica)) == acq.SPECTRUM_BOUNDS

    # Part bound of Z from its 18-bit parts, sum bound by Cauchy-Schwarz and Parseval
    e, q = acq.PRODUCT_BOUNDS
    assert (e, q) == (7, 17) and 1 << (acq.PRODUCT_BITS - 1) == 1 << q
    largest_w = acq.WIPE_GAIN * np.sqrt(2 * 8**2) * np.max(np.hypot(acq.WIPE_COS, acq.WIPE_SIN))
    norm_x = acq.POINTS * largest_w / 2**14
    norms_c = []
    for prn in (1, 6, 17, 32):
        c_re, c_im, _ = acq.code_spectrum(codes.code_chips(codes.gps_ca(prn)), 1023)
        norms_c.append(np.sqrt(np.sum(c_re.astype(float) ** 2 + c_im.astype(float) ** 2)))
    assert max(abs(n - 65_536) for n in norms_c) < 250
    sum_bound = np.sqrt(2) * (norm_x + 250) * (65_536 + 250) / 512 + 8192
    assert sum_bound < 8.5e6 and sum_bound < acq.BOUND_SUM << (12 + e)

    # A full-scale snapshot at every table phase and a strong narrow-band one flag no frame
    rng = np.random.default_rng(8)
    chips = codes.code_chips(codes.gps_ca(6))
    spectrum = acq.code_spectrum_flagged(chips, 1023)
    extreme = np.where(rng.integers(0, 2, 2 * acq.SEGMENT_SAMPLES) > 0, 7, -8)
    tone = np.round(7.4 * np.cos(2 * np.pi * 0.01 * np.arange(2 * acq.SEGMENT_SAMPLES)))
    snapshots = {"full-scale signs": (extreme, -extreme[::-1]),
                 "tone": (tone.astype(np.int64), tone.astype(np.int64)),
                 "tone on the code's strongest line": _clipping_tone(chips, 2)}
    for name, (snap_i, snap_q) in snapshots.items():
        for hz in (-5000, 0, 2500):
            for segment in (0, 1):
                frames = _segment_frames(snap_i, snap_q, segment, hz, spectrum)
                assert not frames["forward"] and not frames["inverse"], (name, hz, segment)
                assert frames["sum"] < sum_bound, (name, hz, segment)
    print(f"largest |cos| + |sin| {widest}; Z sums stay below {sum_bound:.0f}; "
          "no transform flags a search frame")


# A full-scale complex tone on the strongest line of the code spectrum, in 4-bit samples
def _clipping_tone(chips, ms):
    code_re, code_im, _ = acq.code_spectrum(chips, 1023)
    order = acq.bit_reverse(np.arange(acq.POINTS))
    line = int(order[np.argmax(np.hypot(code_re, code_im))])
    phase = 2 * np.pi * line * np.arange(ms * acq.SEGMENT_SAMPLES) * 1024 / 1023 / acq.POINTS
    snap_i = np.clip(np.round(7.4 * np.cos(phase)), -8, 7).astype(np.int64)
    snap_q = np.clip(np.round(7.4 * np.sin(phase)), -8, 7).astype(np.int64)
    return snap_i, snap_q


# Step one segment through the frames by hand and note what saturated in each
def _segment_frames(snap_i, snap_q, segment, hz, spectrum):
    code_re, code_im = spectrum[0], spectrum[1]
    data_re, data_im, _, forward = acq.transform_flagged(
        *acq.wipe_segment(snap_i, snap_q, segment, hz), False, *acq.SEGMENT_BOUNDS)
    rounded = [acq._round_shift(data_re * code_re + data_im * code_im, acq.PRODUCT_SHIFT),
               acq._round_shift(data_im * code_re - data_re * code_im, acq.PRODUCT_SHIFT)]
    clipped = any(np.any(part > 131071) or np.any(part < -131072) for part in rounded)
    z_re, z_im = (np.clip(part, -131072, 131071) for part in rounded)
    _, _, _, inverse = acq.transform_flagged(z_re, z_im, True, *acq.PRODUCT_BOUNDS)
    return {"forward": bool(forward), "clipped": bool(clipped), "inverse": bool(inverse),
            "sum": int(np.abs(z_re).sum() + np.abs(z_im).sum())}


# Word 13 by the rule: the spectrum frame on a miss when flagged, and each segment once
def _word_13_by_rule(snap_i, snap_q, chips, first_bin_hz, step_hz, bins, coh, noncoh, miss):
    spectrum = acq.code_spectrum_flagged(chips, 1023)
    count = int(bool(spectrum[3])) if miss else 0
    for b in range(bins):
        hz = first_bin_hz + b * step_hz
        for segment in range(coh * noncoh):
            frames = _segment_frames(snap_i, snap_q, segment, hz, spectrum)
            count += int(frames["forward"] or frames["clipped"] or frames["inverse"])
    return min(count, 0xFFFF)


def test_word_13_counts_clipped_product_frames():
    chips = codes.code_chips(codes.gps_ca(6))
    tone_i, tone_q = _clipping_tone(chips, 3)
    rng = np.random.default_rng(13)
    noise_i, noise_q = frontend.noise(rng, 3 * 40_920)
    noise_i, noise_q = acq.capture_exact(noise_i, noise_q, 0, 3)

    # Tone in segments 0 and 2 only, so one of the three segments of each bin is quiet
    mixed_i, mixed_q = tone_i.copy(), tone_q.copy()
    quiet = slice(acq.SEGMENT_SAMPLES, 2 * acq.SEGMENT_SAMPLES)
    mixed_i[quiet], mixed_q[quiet] = noise_i[quiet], noise_q[quiet]

    # A job on each snapshot, the second job of a snapshot hitting the spectrum cache
    cases = [("noise", noise_i, noise_q, 0), ("tone", tone_i, tone_q, 2 * 3),
             ("tone in two of three segments", mixed_i, mixed_q, 2 * 2)]
    for name, snap_i, snap_q, expected in cases:
        engine = acq.AcqEngine()
        engine.snapshot = acq.Snapshot(0, 100, 3, snap_i, snap_q)
        for job, miss in ((1, True), (2, False)):
            by_rule = _word_13_by_rule(snap_i, snap_q, chips, 0, 500, 2, 1, 3, miss)
            record = engine.run(job, 0, 1, 3, 0, 500, 2, chips, 1023)
            words = np.frombuffer(record.encode(), dtype="<u4")
            print(f"{name}, job {job}: word 13 reads {words[13]}, {by_rule} by the rule")
            assert record.status == 0 and by_rule == expected, name
            assert words[13] == by_rule and record.saturated_frames == by_rule, name

    # The clipped frames are the product's own: neither transform flags them
    frames = _segment_frames(tone_i, tone_q, 0, 0, acq.code_spectrum_flagged(chips, 1023))
    assert frames["clipped"] and not frames["forward"] and not frames["inverse"]
    frames = _segment_frames(noise_i, noise_q, 0, 0, acq.code_spectrum_flagged(chips, 1023))
    assert not (frames["clipped"] or frames["forward"] or frames["inverse"])
    print("word 13 counts each segment with a clipped product part once and no quiet segment")


def test_capture_exact_against_direct_sums():
    rng = np.random.default_rng(21)
    i = rng.integers(-8, 8, 40_920)
    q = rng.integers(-8, 8, 40_920)
    lo_rate = 0x1234_5678
    snap_i, snap_q = acq.capture_exact(i, q, lo_rate, 1)
    assert len(snap_i) == acq.SEGMENT_SAMPLES
    for m in list(range(40)) + [4091, 8183]:
        sum_i = sum_q = 0
        for j in range(5 * m, 5 * m + 5):
            index = ((j * lo_rate) % 2**32) // 2**29
            cos, sin = acq.CARRIER_COS[index], acq.CARRIER_SIN[index]
            sum_i += int(i[j]) * cos + int(q[j]) * sin
            sum_q += int(q[j]) * cos - int(i[j]) * sin
        assert snap_i[m] == min(max((sum_i + 16) // 32, -8), 7)
        assert snap_q[m] == min(max((sum_q + 16) // 32, -8), 7)

    # Saturate five full-scale samples on either side
    high, low = acq.capture_exact(np.full(40_920, 7), np.full(40_920, -8), 0, 1)
    assert np.all(high == 7) and np.all(low == -8)
    print("capture matches direct sums, rounding and saturation")


def test_exact_search_finds_signal():
    rng = np.random.default_rng(5)
    chips = codes.code_chips(codes.gps_ca(11))
    i, q = frontend.signal(rng, 40_920 * 4, chips, doppler_hz=-1500.0, code_phase_chips=700.0,
                           cn0_dbhz=44.0)
    snap_i, snap_q = acq.capture_exact(i, q, 0, 4)
    result = acq.search_exact(snap_i, snap_q, chips, 1023, -3000, 500, 7, coh=2, noncoh=2)
    value, point, bin_index = result.peaks[0]
    expected = (1023 - 700) * 8192 / 1023
    assert bin_index == 3 and abs(point - expected) <= 1.5
    assert value > 20 * result.noise_floor
    assert result.noise_floor == int(result.cells[-1].sum()) >> 13
    print(f"peak {value} at point {point}, bin {bin_index}, noise floor {result.noise_floor}")


def test_wipe_off_rate_and_table():
    from fractions import Fraction
    assert acq.DOPPLER_SCALE == round(Fraction(2**52, 8_184_000))
    for hz in (-10_000, -9_500, -1, 0, 1, 250, 4_999, 10_000):
        exact = Fraction(hz * 2**32, 8_184_000)
        rate = acq.doppler_rate(hz)
        signed = rate - 2**32 if rate >> 31 else rate
        assert abs(signed - exact) < 1.0
    assert acq.bin_hz(-10_000, 500, 1) == -9_500 and acq.bin_hz(2**31 - 100, 200, 1) == -(2**31) + 100
    quarter = (0, 12, 25, 37, 49, 60, 71, 81, 90, 98, 106, 112, 117, 122, 125, 126, 127)
    assert tuple(acq.WIPE_SIN[:17]) == quarter
    assert tuple(acq.WIPE_COS[16:33]) == tuple(-v for v in quarter)
    print("phase rates within one step of the exact Doppler, table as tabulated")


# Cell values against |corr|^2 / 2^24 computed in floating point from the same wiped points
def test_cell_scale_against_float_correlation():
    rng = np.random.default_rng(77)
    chips = codes.code_chips(codes.gps_ca(14))
    replica = acq.replica_points(chips, 1023) / acq.REPLICA_AMPLITUDE
    for coh, noncoh, cn0 in ((1, 1, 50.0), (3, 2, 42.0), (16, 1, 38.0)):
        i, q = frontend.signal(rng, 40_920 * coh * noncoh, chips, doppler_hz=750.0,
                               code_phase_chips=333.0, cn0_dbhz=cn0)
        snap_i, snap_q = acq.capture_exact(i, q, 0, coh * noncoh)
        result = acq.search_exact(snap_i, snap_q, chips, 1023, 750, 500, 1, coh, noncoh)
        expected = np.zeros(acq.POINTS)
        for group in range(noncoh):
            total = np.zeros(acq.POINTS, dtype=np.complex128)
            for k in range(coh):
                w_re, w_im = acq.wipe_segment(snap_i, snap_q, group * coh + k, 750)
                w = w_re + 1j * w_im
                total += np.fft.ifft(np.fft.fft(w) * np.conj(np.fft.fft(replica))) / 64
            expected += np.abs(total) ** 2 / 2**24
        peak = int(np.argmax(expected))
        error = abs(result.cells[0, peak] - expected[peak]) / expected[peak]
        noise = abs(result.noise_floor - expected.mean()) / expected.mean()
        print(f"coh {coh} noncoh {noncoh}: peak {result.cells[0, peak]} against "
              f"{expected[peak]:.0f} ({100 * error:.2f}%), noise {result.noise_floor} against "
              f"{expected.mean():.0f} ({100 * noise:.2f}%)")
        assert result.peaks[0][1] == peak and error < 0.01 and noise < 0.01


def test_exact_peak_rules():
    cells = np.zeros((2, acq.POINTS), dtype=np.int64)
    cells[0, 8190] = 50
    cells[0, 6] = 60
    cells[1, 300] = 50
    cells[1, 309] = 50
    peaks = acq.peak_cells(cells, 1023)
    assert peaks == [(60, 6, 0), (50, 300, 1), (50, 309, 1)]
    assert acq.peak_cells(np.zeros((1, acq.POINTS), dtype=np.int64), 1023) == [
        (0, 0, 0), (0, 1, 0), (0, 2, 0)]

    # The suppression reaches d points while d x chips per ms < 8192, up to 31 points
    for chips_per_ms, reach in ((256, 31), (257, 31), (273, 30), (511, 16), (512, 15),
                                (1023, 8), (4096, 1), (16_383, 0)):
        for peak, step in ((8000, 1), (10, -1)):
            cells = np.zeros((1, acq.POINTS), dtype=np.int64)
            inside = (peak + step * max(reach, 1)) % acq.POINTS
            outside = (peak - step * (reach + 1)) % acq.POINTS
            cells[0, peak] = 9
            cells[0, inside] = 8
            cells[0, outside] = 7
            want = [(9, peak, 0), (7, outside, 0)] if reach else [(9, peak, 0), (8, inside, 0)]
            assert acq.peak_cells(cells, chips_per_ms)[:2] == want, (chips_per_ms, peak)
    print("wrap suppression up to 31 points and tie order hold")


def test_records_and_rejected_job():
    engine = acq.AcqEngine()
    chips = codes.code_chips(codes.gps_ca(1))
    record = engine.run(4, 0, 1, 1, -500, 250, 5, chips, 1023)
    assert (record.status, record.noise_floor, record.peaks) == (1, 0, [(0, 0, 0)] * 3)
    rng = np.random.default_rng(2)
    i, q = frontend.noise(rng, 40_920)
    engine.capture(1, 12345, i, q, 0, 1)
    assert engine.run(5, 0, 1, 1, 0, 250, 1, chips, 1023).status == 1
    assert engine.run(6, 1, 1, 2, 0, 250, 1, chips, 1023).status == 1
    record = engine.run(7, 1, 1, 1, -250, 250, 3, chips, 1023)
    decoded = records.AcqRecord.decode(record.encode())
    assert decoded == record and decoded.snapshot_count == 12345 and decoded.first_bin_hz == -250
    print("rejected jobs report status 1 with zero peaks; records survive encoding")


def test_invalid_samples_and_front_end_reset():
    engine = acq.AcqEngine()
    chips = codes.code_chips(codes.gps_ca(2))
    rng = np.random.default_rng(4)
    i, q = frontend.noise(rng, 2 * 40_920)
    valid = np.ones(2 * 40_920, dtype=np.int64)
    gaps = [0, 1, 2, 777, 40_919, 40_920, 81_839]
    valid[gaps] = 0
    i[gaps] = 0
    q[gaps] = 0

    # The capture counts its invalid input samples, and every record of the snapshot reports it
    engine.capture(0, 5000, i, q, 0, 2, valid=valid)
    done = engine.run(1, 0, 1, 2, 0, 500, 1, chips, 1023)
    rejected = engine.run(2, 0, 4, 1, 0, 500, 1, chips, 1023)
    assert (done.status, done.invalid_samples) == (0, len(gaps))
    assert (rejected.status, rejected.snapshot_count, rejected.invalid_samples) == (
        1, 5000, len(gaps))
    engine.capture(0, 9000, i, q, 0, 1, valid=valid)
    assert engine.run(3, 0, 1, 1, 0, 500, 1, chips, 1023).invalid_samples == 5

    # A front-end reset ends the capturing job with zero fields and drops the held snapshot
    reset = engine.front_end_reset(4, 3, 2, 5, -750, ring_seq=17)
    assert (reset.status, reset.snapshot_count, reset.noise_floor, reset.invalid_samples,
            reset.saturated_frames, reset.peaks) == (2, 0, 0, 0, 0, [(0, 0, 0)] * 3)
    assert (reset.bins, reset.coh, reset.noncoh, reset.first_bin_hz) == (3, 2, 5, -750)
    after = engine.run(5, 0, 1, 1, 0, 500, 1, chips, 1023)
    assert (after.status, after.snapshot_count, after.invalid_samples) == (1, 0, 0)

    # Words 12 and 13 and the status of the ACQ_DONE event
    words = np.frombuffer(done.encode(), dtype="<u4")
    assert words[12] == len(gaps) and words[13] == done.saturated_frames and not words[14:].any()
    words = np.frombuffer(reset.encode(), dtype="<u4")
    assert words[1] & 0xFF == 2 and not words[12:].any()
    assert reset.done_event().fields()["status"] == 2
    flagged = records.AcqRecord(1, 2, 0, 1, 1, 1, 0, 0, [], 0, 654_720, 0x1_2345)
    words = np.frombuffer(flagged.encode(), dtype="<u4")
    assert words[12] == 654_720 and words[13] == 0xFFFF
    print("invalid samples counted in word 12; a front-end reset gives status 2 and no snapshot")


def test_sample_discontinuity_in_capture():
    engine = acq.AcqEngine()
    chips = codes.code_chips(codes.gps_ca(3))
    rng = np.random.default_rng(5)
    i, q = frontend.noise(rng, 40_920)

    # A discontinuity ends the capturing job with status 3 and zero fields, like a reset
    engine.capture(1, 7000, i, q, 0x1000_0000, 1)
    assert engine.run(1, 1, 1, 1, 0, 500, 1, chips, 1023).status == 0
    cut = engine.sample_discontinuity(2, 4, 1, 2, 1500, ring_seq=9)
    assert (cut.status, cut.snapshot_count, cut.noise_floor, cut.invalid_samples,
            cut.saturated_frames, cut.peaks) == (3, 0, 0, 0, 0, [(0, 0, 0)] * 3)
    assert (cut.ring_seq, cut.bins, cut.coh, cut.noncoh, cut.first_bin_hz) == (9, 4, 1, 2, 1500)

    # No snapshot is held after it, so a search without a capture is rejected at start
    after = engine.run(3, 1, 1, 1, 0, 500, 1, chips, 1023)
    assert (after.status, after.snapshot_count, after.invalid_samples) == (1, 0, 0)
    words = np.frombuffer(cut.encode(), dtype="<u4")
    assert words[1] & 0xFF == 3 and not words[2:11].any() and not words[12:].any()
    assert cut.done_event().fields()["status"] == 3
    print("a sample discontinuity gives status 3 and no snapshot")


def test_spectrum_cache_and_saturated_frames():
    rng = np.random.default_rng(6)
    engine = acq.AcqEngine()
    codes_chips = [codes.code_chips(codes.gps_ca(prn)) for prn in (1, 2, 3)]
    i, q = frontend.noise(rng, 40_920)
    engine.capture(0, 0, i, q, 0, 1)

    # Two entries, refilled in the entry that the last searched job did not use
    misses = [engine.spectrum_lookup(bytes(c), False) for c in
              (codes_chips[0], codes_chips[1], codes_chips[0], codes_chips[2], codes_chips[1],
               codes_chips[2])]
    assert misses == [True, True, False, True, True, False]
    engine.code_ram_written()
    assert engine.spectrum_lookup(bytes(codes_chips[1]), False) is False
    engine.spectrum_lookup(b"weil", True)
    engine.code_ram_written()
    assert engine.spectrum_lookup(b"weil", True) is True

    # A write during a job's pass leaves no entry for its memory code, and keeps an LFSR entry
    engine.run(2, 0, 1, 1, 0, 500, 1, codes_chips[2], 1023, code_tag=b"memory", in_code_ram=True,
               written_in_pass=True)
    assert engine.spectrum_lookup((b"memory", 1023), True) is True
    engine.run(3, 0, 1, 1, 0, 500, 1, codes_chips[0], 1023, written_in_pass=True)
    assert engine.spectrum_lookup((bytes(codes_chips[0]), 1023), False) is False

    # Full-scale frames saturate the output words; a quiet one does not
    _, _, _, flag = acq.transform_flagged(np.full(acq.POINTS, 131071), np.full(acq.POINTS, -131072))
    assert not flag
    _, _, _, flag = acq.transform_flagged(np.zeros(acq.POINTS, dtype=np.int64),
                                          np.zeros(acq.POINTS, dtype=np.int64))
    assert not flag

    # Noise saturates no value in any frame
    record = engine.run(1, 0, 1, 1, 0, 500, 2, codes_chips[0], 1023)
    assert record.saturated_frames == 0
    print(f"spectrum cache refills as specified; {record.saturated_frames} saturated frames")


# Pd of the fixed-point model at the true cell against the noncentral chi-square law
def test_exact_detection_within_1_db_of_theory():
    from scipy import stats
    rng = np.random.default_rng(47)
    chips = codes.code_chips(codes.gps_ca(9))
    noncoh, pfa, trials = 2, 1e-3, 100
    threshold = stats.chi2.isf(pfa, 2 * noncoh)
    checked = 0
    for cn0 in (36.0, 38.0, 40.0):
        detected = 0
        for _ in range(trials):
            i, q = frontend.signal(rng, 40_920 * noncoh, chips, doppler_hz=0.0,
                                   code_phase_chips=0.0, cn0_dbhz=cn0)
            snap_i, snap_q = acq.capture_exact(i, q, 0, noncoh)
            result = acq.search_exact(snap_i, snap_q, chips, 1023, 0, 500, 1, coh=1,
                                      noncoh=noncoh)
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


def test_acq_argument_checks():
    from azmodel.block import Block
    block = Block(num_bands=1)
    m255 = codes.lfsr(8, codes.taps_from_exponents(8, [6, 5, 4]), 0xFF)
    plan = [
        commands.acq(0, 1, 1, 0, 500, 1, 255),
        commands.acq(0, 1, 1, 0, 500, 1, 0),
        commands.acq(0, 1, 1, 0, 500, 1, 256),
        commands.acq(1, 1, 1, 0, 500, 1, 255),
        commands.chan_code(104, m255),
        commands.acq(0, 1, 1, 0, 500, 1, 255),
        commands.acq(0, 1, 1, 0, 500, 0, 510),
        commands.acq(0, 1, 1, 0, 500, 1, 256),
        commands.acq(0, 1, 1, 0, 500, 1, 510),
        commands.acq(0, 1, 1, 0, 500, 1, 16_320),
    ]
    for number, command in enumerate(plan):
        block._execute(0, number, command)
    causes = {e.fields()["number"]: e.fields()["cause"]
              for e in block.event_records({records.EV_CMD_REJECTED})}
    assert causes == {0: commands.REJ_BAD_ARGUMENT, 1: commands.REJ_BAD_ARGUMENT,
                      2: commands.REJ_NO_CODE, 3: commands.REJ_UNIT_ABSENT,
                      5: commands.REJ_BAD_ARGUMENT, 6: commands.REJ_BAD_ARGUMENT,
                      7: commands.REJ_BAD_ARGUMENT}
    assert [number for number, _ in block.acq_jobs] == [8, 9]
    print("ACQ below 256 chips per ms is a bad argument ahead of NO_CODE; 510 and 16,320 taken")
