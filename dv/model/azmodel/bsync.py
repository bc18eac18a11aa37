# Bit synchronizer model

import itertools
from dataclasses import dataclass, field

import numpy as np

DECIDED = 1
UNDECIDED = 2
ABORTED = 3
MAX_REPORTED_BITS = 64


# Bit index of millisecond m under alignment a (a is the last millisecond of bit 0)
def bit_of(m, a, ppb):
    return (m - a - 1) // ppb + 1


def sum_bits(i, a, tint, ppb):
    return [bit_of(m, a, ppb) for m in range(i * tint, (i + 1) * tint)]


def template(bits, a, tint, ppb, count):
    return np.array([sum(bits[b] for b in sum_bits(i, a, tint, ppb)) for i in range(count)],
                    dtype=np.float64)


@dataclass
class TrellisResult:
    metrics: np.ndarray
    best_alignment: int
    bits: list
    margin: float


# Viterbi search over (alignment, sign of the latest bit)
class Trellis:
    def __init__(self, tint=3, ppb=20, one=1):
        self.one = one
        self.tint = tint
        self.ppb = ppb
        self.count = 0
        self.metric = np.zeros((ppb, 2))
        self.paths = [[[1], [-1]] for _ in range(ppb)]

    def push(self, value):
        metric = np.full((self.ppb, 2), np.inf)
        paths = [[None, None] for _ in range(self.ppb)]
        for a in range(self.ppb):
            bits = sum_bits(self.count, a, self.tint, self.ppb)
            for new_index, sign in enumerate((1, -1)):
                for old_index in (0, 1):
                    path = self.paths[a][old_index]
                    fresh = max(bits) - (len(path) - 1)
                    if fresh == 0 and path[-1] != sign:
                        continue
                    if fresh == 0:
                        choices = [()]
                    else:
                        choices = [c + (sign,) for c in
                                   itertools.product((1, -1), repeat=fresh - 1)]
                    for choice in choices:
                        full = path + list(choice)
                        expected = sum(full[b] for b in bits) * self.one
                        cost = self.metric[a, old_index] + (value - expected) ** 2
                        if cost < metric[a, new_index]:
                            metric[a, new_index] = cost
                            paths[a][new_index] = full
                if paths[a][new_index] is None:
                    paths[a][new_index] = self.paths[a][new_index]
        self.metric = metric
        self.paths = paths
        self.count += 1

    def result(self):
        per_alignment = self.metric.min(axis=1)
        order = np.argsort(per_alignment, kind="stable")
        best_a = int(order[0])
        best_s = int(np.argmin(self.metric[best_a]))
        margin = float(per_alignment[order[1]] - per_alignment[best_a]) if self.ppb > 1 else np.inf
        return TrellisResult(per_alignment, best_a, self.paths[best_a][best_s], margin)


# Vectorized trellis with back-pointers, for at most one bit edge in a sum. It runs a batch
# of independent streams side by side when push() gets an array.
class FastTrellis:
    def __init__(self, tint=3, ppb=20, batch=1, one=1.0):
        if tint > ppb:
            raise ValueError("a sum would hold more than one bit edge")
        self.tint = tint
        self.ppb = ppb
        self.count = 0
        self.metric = np.zeros((batch, ppb, 2))
        self.signs = np.array([1.0, -1.0]) * one
        self.edges = []
        self.back = []

    def push(self, value):
        value = np.asarray(value, dtype=np.float64).reshape(-1, 1, 1)
        t, ppb = self.tint, self.ppb
        first = self.count * t
        alignment = np.arange(ppb)
        start = first + (alignment + 1 - first) % ppb
        edge = (start < first + t) & (start > 0)
        old = np.where(edge, start - first, t).astype(np.float64)
        new = t - old
        s = self.signs
        expected = s[None, :, None] * old[:, None, None] + s[None, None, :] * new[:, None, None]
        cost = self.metric[:, :, :, None] + (value[..., None] - expected[None]) ** 2
        choice = np.argmin(cost, axis=2)
        best = np.min(cost, axis=2)
        stay = self.metric + (value - s[None, None, :] * t) ** 2
        self.metric = np.where(edge[None, :, None], best, stay)
        self.edges.append(edge)
        self.back.append(choice.astype(np.int8))
        self.count += 1

    def alignment_metrics(self):
        return self.metric.min(axis=2)

    def margins(self):
        per_alignment = np.sort(self.alignment_metrics(), axis=1)
        return per_alignment[:, 1] - per_alignment[:, 0]

    def result(self, index=0):
        per_alignment = self.metric[index].min(axis=1)
        order = np.argsort(per_alignment, kind="stable")
        best_a = int(order[0])
        state = int(np.argmin(self.metric[index, best_a]))
        bits = [1 - 2 * state]
        for edge, choice in zip(reversed(self.edges), reversed(self.back)):
            if edge[best_a]:
                state = int(choice[index, best_a, state])
                bits.append(1 - 2 * state)
        bits.reverse()
        margin = float(per_alignment[order[1]] - per_alignment[best_a]) if self.ppb > 1 else np.inf
        return TrellisResult(per_alignment, best_a, bits, margin)


def trellis_search(x, tint=3, ppb=20, general=False):
    trellis = Trellis(tint, ppb) if general else make_trellis(tint, ppb)
    for value in np.asarray(x, dtype=np.float64):
        trellis.push(float(value))
    return trellis.result()


# Exhaustive search over every alignment and every bit sequence
def exhaustive_search(x, tint=3, ppb=20):
    x = np.asarray(x, dtype=np.float64)
    count = len(x)
    per_alignment = np.empty(ppb)
    best_bits = []
    for a in range(ppb):
        nbits = bit_of(count * tint - 1, a, ppb) + 1
        sequences = np.array(list(itertools.product((1, -1), repeat=nbits)), dtype=np.float64)
        membership = np.zeros((nbits, count))
        for i in range(count):
            for b in sum_bits(i, a, tint, ppb):
                membership[b, i] += 1
        templates = sequences @ membership
        cost = ((templates - x) ** 2).sum(axis=1)
        k = int(np.argmin(cost))
        per_alignment[a] = cost[k]
        best_bits.append(sequences[k].astype(int).tolist())
    order = np.argsort(per_alignment, kind="stable")
    best_a = int(order[0])
    margin = float(per_alignment[order[1]] - per_alignment[best_a]) if ppb > 1 else np.inf
    return TrellisResult(per_alignment, best_a, best_bits[best_a], margin)


@dataclass
class BitSyncResult:
    status: int
    edge: int = 0
    bits: list = field(default_factory=list)
    sums: int = 0
    margin: float = 0.0

    @property
    def signs(self):
        return signs_word(self.bits)


# Event word of decided signs, first bit in bit 0, 1 for a -1 bit
def signs_word(bits):
    return sum(1 << k for k, bit in enumerate(bits[:MAX_REPORTED_BITS]) if bit < 0)


# Fixed point of the engine
SCALE_BITS = 8
MARGIN_BITS = 8
SCALED_MAX = 32767
HEAD_SUMS = 32


def _round_div(numerator, denominator):
    """Nearest integer of a quotient, halves away from zero."""
    magnitude = (2 * abs(numerator) + denominator) // (2 * denominator)
    return magnitude if numerator >= 0 else -magnitude


class BitSyncJob:
    """One bit-sync slot fed with 1 ms prompt I values, as the engine runs it."""

    def __init__(self, tint=3, ppb=20, margin=0, min_sums=10, max_sums=1000):
        self.tint = tint
        self.ppb = ppb
        self.margin = int(margin)
        self.min_sums = min_sums
        self.max_sums = max_sums
        self.estimate_sums = head_sums(min_sums)
        self.partial = []
        self.sums = []
        self.scaled = []
        self.total = None
        self.trellis = None
        self.result = None

    def scaled_sums(self):
        return list(self.scaled), 1 << SCALE_BITS

    def push(self, prompt_i):
        if self.result is not None:
            return self.result
        self.partial.append(int(prompt_i))
        if len(self.partial) < self.tint:
            return None
        value = sum(self.partial)
        self.partial = []
        return self.push_sum(value)

    def push_sum(self, value):
        if self.result is not None:
            return self.result
        self.sums.append(int(value))
        n = len(self.sums)
        if n < self.estimate_sums and n < self.max_sums:
            return None

        # Estimate the amplitude once, then run the trellis on every scaled sum
        if self.trellis is None:
            self.total = sum(abs(x) for x in self.sums)
            self.trellis = make_trellis(self.tint, self.ppb, one=1 << SCALE_BITS)
            pending = self.sums
        else:
            pending = self.sums[-1:]
        for x in pending:
            self.scaled.append(self._scale(x))
            self.trellis.push(self.scaled[-1])

        # Decide on the margin, or give up at the maximum
        if n >= self.min_sums and _margin(self.trellis) > self.margin_units():
            best = self.trellis.result()
            self.result = BitSyncResult(DECIDED, best.best_alignment,
                                        best.bits[:MAX_REPORTED_BITS], n,
                                        best.margin / (1 << 2 * SCALE_BITS))
        elif n >= self.max_sums:
            self.result = BitSyncResult(UNDECIDED, sums=n)
        return self.result

    def _scale(self, x):
        if self.total == 0:
            return 0
        head = len(self.sums[:self.estimate_sums])
        scaled = _round_div(x * (self.tint * head << SCALE_BITS), self.total)
        return max(-SCALED_MAX, min(SCALED_MAX, scaled))

    def margin_units(self):
        return self.margin << (2 * SCALE_BITS - MARGIN_BITS)


def _margin(trellis):
    if isinstance(trellis, FastTrellis):
        return float(trellis.margins()[0])
    return trellis.result().margin


def make_trellis(tint, ppb, one=1):
    return FastTrellis(tint, ppb, one=one) if tint <= ppb else Trellis(tint, ppb, one=one)


# Bit sync of sums already formed, margin in normalized units
def bitsync(x, tint=3, ppb=20, margin=4.0, min_sums=10, max_sums=None):
    max_sums = len(x) if max_sums is None else min(max_sums, len(x))
    job = BitSyncJob(tint, ppb, round(margin * (1 << MARGIN_BITS)), min_sums, max_sums)
    for value in list(x)[:max_sums]:
        result = job.push_sum(int(value))
        if result is not None:
            return result
    return BitSyncResult(UNDECIDED, sums=max_sums)


# Amplitude estimate from the first min(N, 32) sums
def head_sums(min_sums):
    return min(max(min_sums, 1), HEAD_SUMS)


# Vectorized scaling of many streams' sums, as _scale does one value
def scale_array(sums, tint, min_sums):
    sums = np.asarray(sums, dtype=np.int64)
    estimate_sums = head_sums(min_sums)
    total = np.abs(sums[:, :estimate_sums]).sum(axis=1, keepdims=True)
    numerator = sums * (tint * estimate_sums << SCALE_BITS)
    safe = np.maximum(total, 1)
    magnitude = np.minimum((2 * np.abs(numerator) + safe) // (2 * safe), SCALED_MAX)
    return np.where(total == 0, 0, np.sign(numerator) * magnitude)


# 1 ms prompt I values of random data bits in Gaussian noise, one seeded trial
def trial_prompts(trial, cn0_dbhz=27.0, ms=999, sigma=4000.0, ppb=20, seed_base=27_000):
    rng = np.random.default_rng(seed_base + trial)
    alignment = int(rng.integers(0, ppb))
    amplitude = np.sqrt(2 * 10 ** (cn0_dbhz / 10) * 1e-3) * sigma
    bits = rng.choice([1, -1], ms // ppb + 2)
    index = (np.arange(ms) - alignment - 1) // ppb + 1
    prompts = np.round(amplitude * bits[index] + rng.normal(0, sigma, ms)).astype(np.int64)
    return alignment, prompts


# Correlate 1 ms prompt signs with the secondary code at every phase
def secondary_search(prompt_i, chips):
    signs = np.where(np.asarray(prompt_i) < 0, -1, 1)
    code = 1 - 2 * np.asarray(chips, dtype=np.int64)
    m = len(code)
    index = (np.arange(m)[:, None] + np.arange(len(signs))[None, :]) % m
    correlation = (code[index] * signs[None, :]).sum(axis=1)
    phase = int(np.argmax(np.abs(correlation)))
    return phase, int(abs(correlation[phase]))
