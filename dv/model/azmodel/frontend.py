# Front-end model and sample files

import numpy as np

SAMPLE_MIN = -8
SAMPLE_MAX = 7
DC_SHIFT = 11
FS = 40.92e6
CORE_PERIOD_PS = 1880
FE_RATIO = 13
SLOT_DELAY_CYCLES = 42


def slot_start_edges(phase_ps, core_period_ps=CORE_PERIOD_PS):
    """Core clock edges from the last one at or before a front-end edge, which comes phase_ps
    after it, to the first one later than that edge plus SLOT_DELAY_CYCLES, which starts the
    slot of the sample taken on that edge."""
    if not 0 <= phase_ps < core_period_ps:
        raise ValueError("the phase lies within one core period")
    return (SLOT_DELAY_CYCLES * core_period_ps + phase_ps) // core_period_ps + 1


def _wrap16(x):
    return ((x + 0x8000) & 0xFFFF) - 0x8000


# Run the DC accumulator over one component, keeping the estimate after each sample if asked
def _dc_run(x, acc, trace):
    y = np.empty_like(x)
    d_after = np.empty_like(x) if trace else None
    a = acc
    for n, v in enumerate(x.tolist()):
        d = a >> DC_SHIFT
        y[n] = min(max(v - d, SAMPLE_MIN), SAMPLE_MAX)
        a = _wrap16(a + v - d)
        if trace:
            d_after[n] = a >> DC_SHIFT
    return y, d_after, a


# Remove DC from one component the way the front end does
def dc_remove(x, enable=True, acc=0):
    x = np.asarray(x, dtype=np.int64)
    if not enable:
        return x.copy(), acc
    y, _, a = _dc_run(x, acc, trace=False)
    return y, a


# Remove DC and give the estimate d that follows each sample
def dc_trace(x, acc=0):
    y, d_after, _ = _dc_run(np.asarray(x, dtype=np.int64), acc, trace=True)
    return y, d_after


class DcRemoval:
    def __init__(self):
        self.acc = [0, 0]

    @property
    def estimate(self):
        return tuple(a >> DC_SHIFT for a in self.acc)

    def run(self, i, q, enable=True):
        yi, self.acc[0] = dc_remove(i, enable, self.acc[0])
        yq, self.acc[1] = dc_remove(q, enable, self.acc[1])
        return yi, yq

    def register(self):
        di, dq = self.estimate
        return (di & 0xFF) | ((dq & 0xFF) << 8)


# Window statistics over complete windows of 2^log2 samples
def agc_windows(i, q, log2):
    size = 1 << log2
    count = len(i) // size
    i = np.asarray(i[: count * size], dtype=np.int64).reshape(count, size)
    q = np.asarray(q[: count * size], dtype=np.int64).reshape(count, size)
    magnitude = (np.abs(i) + np.abs(q)).sum(axis=1)
    saturated = ((i == SAMPLE_MIN) | (i == SAMPLE_MAX)).sum(axis=1)
    saturated += ((q == SAMPLE_MIN) | (q == SAMPLE_MAX)).sum(axis=1)
    return magnitude, saturated


class Agc:
    def __init__(self, log2=12):
        self.log2 = log2
        self.mag = 0
        self.sat = 0
        self._i = np.zeros(0, dtype=np.int64)
        self._q = np.zeros(0, dtype=np.int64)

    def run(self, i, q):
        self._i = np.concatenate([self._i, np.asarray(i, dtype=np.int64)])
        self._q = np.concatenate([self._q, np.asarray(q, dtype=np.int64)])
        size = 1 << self.log2
        whole = len(self._i) // size * size
        if whole:
            mag, sat = agc_windows(self._i[:whole], self._q[:whole], self.log2)
            self.mag, self.sat = int(mag[-1]), int(sat[-1])
            self._i, self._q = self._i[whole:], self._q[whole:]


# Sample files for the testbench sample player. Band 2 sits above the valid bit, so that a word
# without it is the word of a two-band build.
NUM_BANDS_MAX = 3
VALID_BIT = 16
BAND_SHIFTS = (0, 8, 17)
WORD_DIGITS = 7


def pack_word(valid, bands):
    word = int(valid) << VALID_BIT
    for b, (i, q) in enumerate(bands):
        word |= ((int(i) & 0xF) | ((int(q) & 0xF) << 4)) << BAND_SHIFTS[b]
    return word


def sample_words(i0, q0, i1=None, q1=None, valid=None, i2=None, q2=None):
    n = len(i0)
    valid = np.ones(n, dtype=np.int64) if valid is None else np.asarray(valid, dtype=np.int64)
    words = (valid & 1) << VALID_BIT
    for shift, (i, q) in zip(BAND_SHIFTS, ((i0, q0), (i1, q1), (i2, q2))):
        if i is not None:
            words |= (np.asarray(i, dtype=np.int64) & 0xF) << shift
        if q is not None:
            words |= (np.asarray(q, dtype=np.int64) & 0xF) << (shift + 4)
    return words


def word_valid(words):
    return (np.asarray(words, dtype=np.int64) >> VALID_BIT) & 1


def word_band(words, band):
    """I and Q of one band, as signed 4-bit values whatever the valid bit."""
    words = np.asarray(words, dtype=np.int64)
    i = (words >> BAND_SHIFTS[band]) & 0xF
    q = (words >> (BAND_SHIFTS[band] + 4)) & 0xF
    return np.where(i >= 8, i - 16, i), np.where(q >= 8, q - 16, q)


def format_words(words):
    return "".join(f"{w:0{WORD_DIGITS}x}\n" for w in np.asarray(words, dtype=np.int64).tolist())


def write_sample_file(path, i0, q0, i1=None, q1=None, valid=None, i2=None, q2=None):
    words = sample_words(i0, q0, i1, q1, valid, i2, q2)
    with open(path, "w") as handle:
        handle.write(format_words(words))
    return len(words)


def read_sample_file(path):
    """Valid bit and I and Q of every band, band 0 first."""
    words = np.array([int(line, 16) for line in open(path) if line.strip()], dtype=np.int64)
    fields = [word_valid(words)]
    for band in range(NUM_BANDS_MAX):
        fields += [part.astype(np.int8) for part in word_band(words, band)]
    return tuple(fields)


# Signal generation
def quantize(x, scale=1.0):
    return np.clip(np.round(x * scale), SAMPLE_MIN, SAMPLE_MAX).astype(np.int8)


def noise(rng, n, sigma=2.5):
    return quantize(rng.normal(0, sigma, n)), quantize(rng.normal(0, sigma, n))


def signal(rng, n, chips, fs=FS, chip_rate=1.023e6, doppler_hz=0.0, code_phase_chips=0.0,
           cn0_dbhz=45.0, sigma=2.5, carrier_phase=0.0, data=None, data_chips=None,
           boc=0, secondary=None, first_sample=0):
    chips = np.asarray(chips, dtype=np.uint8)
    length = len(chips)
    t = first_sample + np.arange(n, dtype=np.float64)
    position = code_phase_chips + t * chip_rate / fs
    chip = np.floor(position).astype(np.int64)
    sign = 1.0 - 2.0 * chips[chip % length]
    if boc:
        sub = np.floor((position - chip) * (1 << boc)).astype(np.int64) & 1
        sign *= 1.0 - 2.0 * sub
    if secondary is not None:
        sign *= 1.0 - 2.0 * np.asarray(secondary)[(chip // length) % len(secondary)]
    if data is not None:
        per_bit = data_chips or 20 * length
        sign *= 1.0 - 2.0 * np.asarray(data)[(chip // per_bit) % len(data)]
    amplitude = np.sqrt(10 ** (cn0_dbhz / 10) * 2 * sigma**2 / fs)
    phase = 2 * np.pi * doppler_hz * t / fs + carrier_phase
    i = amplitude * sign * np.cos(phase) + rng.normal(0, sigma, n)
    q = amplitude * sign * np.sin(phase) + rng.normal(0, sigma, n)
    return quantize(i), quantize(q)
