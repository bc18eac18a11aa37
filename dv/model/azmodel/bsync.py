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
    def __init__(self, tint=3, ppb=20):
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
                        expected = sum(full[b] for b in bits)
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
    def __init__(self, tint=3, ppb=20, batch=1):
        if tint > ppb:
            raise ValueError("a sum would hold more than one bit edge")
        self.tint = tint
        self.ppb = ppb
        self.count = 0
        self.metric = np.zeros((batch, ppb, 2))
        self.signs = np.array([1.0, -1.0])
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
        bits = [int(self.signs[state])]
        for edge, choice in zip(reversed(self.edges), reversed(self.back)):
            if edge[best_a]:
                state = int(choice[index, best_a, state])
                bits.append(int(self.signs[state]))
        bits.reverse()
        margin = float(per_alignment[order[1]] - per_alignment[best_a]) if self.ppb > 1 else np.inf
        return TrellisResult(per_alignment, best_a, bits, margin)


def make_trellis(tint, ppb):
    return FastTrellis(tint, ppb) if tint <= ppb else Trellis(tint, ppb)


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


# The amplitude is estimated from the first min_sums sums before the trellis starts
def bitsync(x, tint=3, ppb=20, margin=4.0, min_sums=10, max_sums=None, amplitude=None):
    x = np.asarray(x, dtype=np.float64)
    max_sums = len(x) if max_sums is None else min(max_sums, len(x))
    if amplitude is None:
        amplitude = np.mean(np.abs(x[: max(min_sums, 1)])) / tint
    scaled = x[:max_sums] / amplitude if amplitude > 0 else np.zeros(max_sums)
    trellis = make_trellis(tint, ppb)
    for n, value in enumerate(scaled.tolist(), start=1):
        trellis.push(value)
        if n >= min_sums and _margin(trellis) > margin:
            result = trellis.result()
            return BitSyncResult(DECIDED, result.best_alignment, result.bits[:MAX_REPORTED_BITS],
                                 n, result.margin)
    return BitSyncResult(UNDECIDED, sums=max_sums)


def _margin(trellis):
    if isinstance(trellis, FastTrellis):
        return float(trellis.margins()[0])
    return trellis.result().margin


# Correlate 1 ms prompt signs with the secondary code at every phase
def secondary_search(prompt_i, chips):
    signs = np.where(np.asarray(prompt_i) < 0, -1, 1)
    code = 1 - 2 * np.asarray(chips, dtype=np.int64)
    m = len(code)
    index = (np.arange(m)[:, None] + np.arange(len(signs))[None, :]) % m
    correlation = (code[index] * signs[None, :]).sum(axis=1)
    phase = int(np.argmax(np.abs(correlation)))
    return phase, int(abs(correlation[phase]))
