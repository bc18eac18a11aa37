# Bit synchronizer model tests

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import bsync

WORKED = [3, 3, 1] + [-3] * 6 + [1, 3, 3, 3]


def test_worked_sequence():
    for general in (False, True):
        result = bsync.trellis_search(WORKED, tint=3, ppb=20, general=general)
        assert result.best_alignment == 7
        assert result.bits == [1, -1, 1]
    exhaustive = bsync.exhaustive_search(WORKED, tint=3, ppb=20)
    assert exhaustive.best_alignment == 7 and exhaustive.bits == [1, -1, 1]
    edges = [7 + 20 * k for k in range(2)]
    assert edges == [7, 27]
    assert [bsync.bit_of(m, 7, 20) for m in (7, 8, 27, 28)] == [0, 1, 1, 2]
    decided = bsync.bitsync(WORKED, tint=3, ppb=20, margin=1.0, min_sums=len(WORKED))
    assert decided.status == bsync.DECIDED and decided.edge == 7
    assert decided.bits == [1, -1, 1]
    print(f"worked sequence: edges {edges} ms, bits {decided.bits}, margin {decided.margin:.2f}")


@pytest.mark.parametrize("tint,value", [(3, 3.0), (3, -3.0), (1, 1.0)])
def test_constant_stream_stays_undecided(tint, value):
    x = np.full(200, value)
    result = bsync.bitsync(x, tint=tint, ppb=20, margin=0.0, min_sums=5, max_sums=200)
    assert result.status == bsync.UNDECIDED and result.sums == 200
    metrics = bsync.trellis_search(x[:40], tint=tint).metrics
    assert np.all(metrics == metrics[0])
    print(f"constant {value:+} stream of {tint} ms sums: undecided after {result.sums} sums")


def random_case(rng, tint, ppb, bits_wanted, sigma):
    a = int(rng.integers(0, ppb))
    count = max(1, ((bits_wanted - 1) * ppb + a + 1) // tint)
    while bsync.bit_of(count * tint - 1, a, ppb) + 1 > bits_wanted:
        count -= 1
    nbits = bsync.bit_of(count * tint - 1, a, ppb) + 1
    data = list(rng.choice([1, -1], nbits))
    x = bsync.template(data, a, tint, ppb, count) + rng.normal(0, sigma, count)
    return x


@pytest.mark.parametrize("tint,ppb", [(3, 20), (1, 20), (3, 5), (3, 2), (1, 4)])
def test_trellis_equals_exhaustive(tint, ppb):
    rng = np.random.default_rng(100 * tint + ppb)
    checked = 0
    for bits_wanted in range(1, 11):
        for _ in range(3):
            x = random_case(rng, tint, ppb, bits_wanted, sigma=rng.uniform(0.3, 2.5))
            exhaustive = bsync.exhaustive_search(x, tint, ppb)
            for general in (False, True):
                if not general and tint > ppb:
                    continue
                trellis = bsync.trellis_search(x, tint, ppb, general=general)
                assert np.allclose(trellis.metrics, exhaustive.metrics)
                assert trellis.best_alignment == exhaustive.best_alignment
                assert trellis.bits == exhaustive.bits
            checked += 1
    print(f"tint {tint}, {ppb} periods a bit: trellis equals exhaustive search in {checked} cases")


def test_edge_rate_at_27_dbhz():
    trials, tint, ppb = 500, 3, 20
    alignment = np.empty(trials, dtype=np.int64)
    prompts = []
    for t in range(trials):
        alignment[t], p = bsync.trial_prompts(t)
        prompts.append(p)
    sums = np.array(prompts).reshape(trials, -1, tint).sum(axis=2)
    count = sums.shape[1]
    scaled = bsync.scale_array(sums, tint, count)
    trellis = bsync.FastTrellis(tint, ppb, batch=trials, one=1 << bsync.SCALE_BITS)
    for i in range(count):
        trellis.push(scaled[:, i])
    found = np.argmin(trellis.alignment_metrics(), axis=1)
    misses = np.flatnonzero(found != alignment)
    for t in misses:
        print(f"miss: trial {t}, edge {alignment[t]}, found {found[t]}")

    # The streaming slot model agrees with the batch on a few trials
    for t in list(misses[:3]) + [0, 1, 2]:
        job = bsync.BitSyncJob(tint, ppb, 0, count, count)
        for value in prompts[t]:
            result = job.push(value)
        assert result.status == bsync.DECIDED and result.edge == found[t]
        assert job.scaled == scaled[t].tolist()
    rate = 1 - len(misses) / trials
    print(f"27 dB-Hz: correct edge in {rate:.1%} of {trials} trials of {count} sums")
    assert rate >= 0.99


def test_secondary_search():
    rng = np.random.default_rng(8)
    chips = rng.integers(0, 2, 25)
    phase = 17
    signs = (1 - 2 * chips[(phase + np.arange(100)) % 25]) * -1.0
    noisy = signs + rng.normal(0, 0.5, 100)
    found, magnitude = bsync.secondary_search(noisy, chips)
    assert found == phase and magnitude > 60
    print(f"secondary phase {found} found with correlation {magnitude}")


@pytest.mark.parametrize("tint,min_sums", [(3, 50), (1, 32), (3, 7), (1, 1)])
def test_amplitude_from_head_of_32_sums(tint, min_sums):
    from fractions import Fraction
    rng = np.random.default_rng(tint * 1000 + min_sums)
    count = min_sums + 40
    sums = [int(v) for v in rng.integers(-(1 << 29), 1 << 29, count)]

    # Sums after the head are ten times larger, so they would move an estimate over all N
    head = min(min_sums, 32)
    sums = sums[:head] + [10 * v for v in sums[head:]]
    job = bsync.BitSyncJob(tint, 20, 1 << 30, min_sums, count)
    fed = []
    for value in sums:
        job.push_sum(value)
        fed.append(len(job.scaled))

    # Nothing enters the trellis before the head is complete, then every sum as it arrives
    assert fed[:head - 1] == [0] * (head - 1) and fed[head - 1:] == list(range(head, count + 1))
    total = sum(abs(v) for v in sums[:head])
    for value, scaled in zip(sums, job.scaled):
        exact = Fraction(256 * tint * head * value, total)
        nearest = int(abs(exact) + Fraction(1, 2)) * (1 if exact >= 0 else -1)
        assert scaled == max(-32767, min(32767, nearest))
    assert job.result.status == bsync.UNDECIDED
    print(f"tint {tint}, N {min_sums}: S over the first {head} sums, {count} sums scaled")
