# Code generators against galois and the code properties

import sys
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes

GF2 = galois.GF(2)


# Map a galois polynomial onto the specification's registers. galois's feedback_poly is the
# polynomial x^n + ... + 1 that the specification turns into taps (term x^i sets tap bit i-1),
# and galois's state[j] is stage j+1, which is bit j of the specification's state word.
def spec_taps(poly):
    stages = poly.degree
    exponents = [e for e in poly.nonzero_degrees.tolist() if e > 0]
    return stages, codes.taps_from_exponents(stages, exponents)


def galois_sequence(poly, state_word, count):
    stages = poly.degree
    state = [(state_word >> j) & 1 for j in range(stages)]
    lfsr = galois.FLFSR(poly, state=GF2(state))
    return np.array(lfsr.step(count), dtype=np.uint8)


def some_primitive_polys(degree, how_many=3):
    polys = list(galois.primitive_polys(2, degree))
    picks = [polys[0], polys[len(polys) // 2], polys[-1]][:how_many]
    assert all(p.is_primitive() for p in picks)
    return picks


def cyclic_runs(seq):
    start = int(np.flatnonzero(seq != seq[-1])[0])
    rolled = np.roll(seq, -start)
    edges = np.flatnonzero(np.diff(rolled.astype(np.int8)) != 0) + 1
    bounds = np.concatenate([[0], edges, [len(rolled)]])
    return [(int(rolled[a]), int(b - a)) for a, b in zip(bounds[:-1], bounds[1:])]


def periodic_correlation(a, b):
    x = 1.0 - 2.0 * a
    y = 1.0 - 2.0 * b
    return np.rint(np.fft.ifft(np.fft.fft(x) * np.conj(np.fft.fft(y))).real).astype(np.int64)


@pytest.mark.parametrize("degree", range(5, 11))
def test_lfsr_matches_galois_and_golomb(degree):
    rng = np.random.default_rng(degree)
    for poly in some_primitive_polys(degree):
        stages, taps = spec_taps(poly)
        init = int(rng.integers(1, 1 << stages))
        period = (1 << stages) - 1
        ours, _ = codes.lfsr_run(stages, taps, init, 2 * period)
        assert np.array_equal(ours, galois_sequence(poly, init, 2 * period)), str(poly)
        seq = ours[:period]

        # Balance, runs and two-valued autocorrelation
        assert int(seq.sum()) == 1 << (stages - 1)
        runs = cyclic_runs(seq)
        assert len(runs) == 1 << (stages - 1)
        for length in range(1, stages - 1):
            for value in (0, 1):
                count = sum(1 for v, n in runs if v == value and n == length)
                assert count == 1 << (stages - length - 2), (length, value)
        assert (0, stages - 1) in runs and (1, stages) in runs
        corr = periodic_correlation(seq, seq)
        assert corr[0] == period and np.all(corr[1:] == -1)
    print(f"degree {degree}: galois sequences and Golomb's properties agree")


def test_gps_g1_example_and_ca_codes():
    g1, _ = codes.lfsr_run(10, 0x204, 0x3FF, 1023)
    poly = galois.Poly.Degrees([10, 3, 0])
    assert np.array_equal(g1, galois_sequence(poly, 0x3FF, 1023))

    # First ten chips in octal, from the GPS interface specification's code table
    first_octal = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455,
                   7: 0o1131, 8: 0o1454}
    selectors = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10),
                 7: (1, 8), 8: (2, 9)}
    for prn, octal in first_octal.items():
        chips = codes.code_chips(codes.gps_ca(prn))
        assert int("".join(map(str, chips[:10])), 2) == octal

        # Build G2 with the classic phase selector, independently of the start state
        g2 = [1] * 10
        g2i = []
        for _ in range(1023):
            a, b = selectors[prn]
            g2i.append(g2[a - 1] ^ g2[b - 1])
            fb = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
            g2 = [fb] + g2[:-1]
        assert np.array_equal(chips, g1 ^ np.array(g2i, dtype=np.uint8))
    print("C/A codes 1 to 8 agree with the code table and the phase selector")


@pytest.mark.parametrize("degree,first,second,values", [
    (10, [10, 3], [10, 9, 8, 6, 3, 2], (-1, -65, 63)),
    (5, [5, 2], [5, 4, 3, 2], (-1, -9, 7)),
])
def test_gold_three_valued(degree, first, second, values):
    ta = codes.taps_from_exponents(degree, first)
    tb = codes.taps_from_exponents(degree, second)
    period = (1 << degree) - 1
    a, _ = codes.lfsr_run(degree, ta, 1, period)
    b, _ = codes.lfsr_run(degree, tb, 1, period)
    assert set(periodic_correlation(a, b).tolist()) <= set(values)
    rng = np.random.default_rng(degree)
    family = [codes.code_chips(codes.gold(ta, tb, 1, int(s), len=period, stages_a=degree,
                                          stages_b=degree))
              for s in rng.integers(1, 1 << degree, 4)]
    for x in family:
        side = periodic_correlation(x, x)[1:]
        assert set(side.tolist()) <= set(values)
        for y in family:
            if x is not y:
                assert set(periodic_correlation(x, y).tolist()) <= set(values)
    print(f"degree {degree}: Gold correlations within {values}")


def test_short_cycles_and_period_restart():
    stages, taps = 6, codes.taps_from_exponents(6, [5])
    m, _ = codes.lfsr_run(stages, taps, 0b101, 63)
    n, _ = codes.lfsr_run(stages, taps, 0b111, 63)
    code = codes.CodeDef(codes.CODE_LFSR, 50, a_stages=6, a_taps=taps, a_init=0b101, a_short=21,
                         b_enable=True, b_stages=6, b_taps=taps, b_init=0b111, b_short=0)
    chips = codes.code_chips(code)
    expected = np.concatenate([m[:21], m[:21], m[:8]]) ^ n[:50]
    assert np.array_equal(chips, expected)
    stream = codes.code_stream(code, 45, 20)
    assert np.array_equal(stream, np.concatenate([chips[45:], chips[:15]]))
    truncated = codes.code_chips(codes.lfsr(10, 0x204, 0x3FF, length=1000))
    assert np.array_equal(truncated, codes.lfsr_run(10, 0x204, 0x3FF, 1000)[0])
    print("short cycles and period restarts agree")


@pytest.mark.parametrize("p", [7, 11, 13, 61, 10223])
def test_legendre_against_galois(p):
    table = codes.legendre_table(p)
    assert table[0] == 0
    for k in range(1, p):
        assert table[k] == (galois.legendre_symbol(k, p) == 1)
        if k < 200:
            assert galois.jacobi_symbol(k, p) == galois.legendre_symbol(k, p)
    print(f"Legendre table of {p} agrees with galois")


def weil_reference(p, w, i, bits7, t):
    def l(k):
        return 1 if galois.legendre_symbol(k % p, p) == 1 else 0

    inserted = [(bits7 >> (6 - j)) & 1 for j in range(7)]
    if t < i:
        return l(t) ^ l(t + w)
    if t < i + 7:
        return inserted[t - i]
    return l(t - 7) ^ l(t - 7 + w)


@pytest.mark.parametrize("p,w,insert_at", [(10223, 5111, 411), (10223, 10000, 30),
                                           (10223, 3, 10222), (61, 59, 28)])
def test_weil_windows(p, w, insert_at):
    code = codes.weil(p, w, insert_at)
    chips = codes.code_chips(code)
    length = p + 7
    assert len(chips) == length

    # Check 32-chip windows at the insertion, the Legendre wrap and the period end
    starts = {insert_at // 32 * 32, (insert_at + 6) // 32 * 32, (p - w) // 32 * 32,
              (length - 1) // 32 * 32, 0}
    for start in sorted(starts):
        window = codes.code_stream(code, start, 32)
        expected = [weil_reference(p, w, insert_at, codes.WEIL_INSERT, (start + t) % length)
                    for t in range(32)]
        assert window.tolist() == expected, f"window at chip {start}"
    if insert_at % 32 > 25:
        print(f"insertion at {insert_at} straddles the window boundary at {insert_at // 32 * 32 + 32}")
    print(f"Weil p={p} w={w} windows {sorted(starts)} agree")


def test_weil_l1c_prn1():
    # Weil index 5111 and insertion index 412 (counted from 1) with the published first and
    # last 24 chips, in octal
    chips = codes.code_chips(codes.weil(10223, 5111, 411))
    assert int("".join(map(str, chips[:24])), 2) == 0o05752067
    assert int("".join(map(str, chips[-24:])), 2) == 0o20173742
    print("L1C pilot code 1 matches its published chips")


def test_memory_codes_and_packing():
    rng = np.random.default_rng(9)
    chips = rng.integers(0, 2, 5000).astype(np.uint8)
    data = codes.pack_chips(chips)
    assert len(data) % 8 == 0
    word = int.from_bytes(data[8:16], "little")
    assert [(word >> b) & 1 for b in range(64)] == chips[64:128].tolist()
    assert np.array_equal(codes.unpack_chips(data, 5000), chips)
    ram = codes.CodeRam()
    ram.load(5, chips)
    assert np.array_equal(codes.code_chips(codes.mem(5, 5000), ram), chips)
    ram.build_legendre(10, 10223)
    assert np.array_equal(codes.code_chips(codes.weil(10223, 7, 99, table_slot=10), ram),
                          codes.weil_code(10223, 7, 99))
    print("memory codes, packing and code RAM tables agree")


def test_boc_and_secondary():
    sixteenth = np.arange(16)
    assert codes.boc_bit(sixteenth, 1).tolist() == [0] * 8 + [1] * 8
    assert codes.boc_bit(sixteenth, 2).tolist() == ([0] * 4 + [1] * 4) * 2
    assert codes.boc_bit(sixteenth, 3).tolist() == ([0] * 2 + [1] * 2) * 4
    sec = np.array([1, 1, 1, 0, 0], dtype=np.uint8)
    assert codes.secondary_stream(sec, 3, 7).tolist() == [0, 0, 1, 1, 1, 0, 0]
    assert codes.secondary_chip(sec, 4, 3) == 1
    print("BOC subcarrier bits and secondary chips agree")
