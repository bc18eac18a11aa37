# Loop engine model

import math
from dataclasses import dataclass, field

FS = 40.92e6
ERROR_ONE = 1 << 16
STATE_FRACTION = 16
AIDING_SHIFT = 20
MANTISSA_MAX = (1 << 23) - 1
M32 = 0xFFFF_FFFF

# Loop filter constants (noise bandwidth to natural frequency and damping)
PLL2_BN_TO_WN = 0.53
PLL2_A2 = math.sqrt(2.0)
PLL3_BN_TO_WN = 0.7845
PLL3_A3 = 1.1
PLL3_B3 = 2.4
FLL1_BN_TO_WN = 0.25
FLL2_BN_TO_WN = 0.53
DLL1_BN_TO_K = 4.0


# Coefficient words: signed 24-bit mantissa in [23:0], right shift in [28:24]
def coefficient_word(gain):
    shift = 31
    while shift > 0 and abs(round(gain * (1 << shift))) > MANTISSA_MAX:
        shift -= 1
    mantissa = max(-MANTISSA_MAX, min(MANTISSA_MAX, round(gain * (1 << shift))))
    return (mantissa & 0xFF_FFFF) | (shift << 24)


def coefficient_fields(word):
    mantissa = word & 0xFF_FFFF
    if mantissa >> 23:
        mantissa -= 1 << 24
    return mantissa, (word >> 24) & 0x1F


def apply_coefficient(word, error):
    mantissa, shift = coefficient_fields(word)
    half = (1 << (shift - 1)) if shift else 0
    return (mantissa * int(error) + half) >> shift


def _round_state(value, shift=STATE_FRACTION):
    return (value + (1 << (shift - 1))) >> shift


def coefficient_gain(word):
    mantissa, shift = coefficient_fields(word)
    return mantissa / (1 << shift)


# Hz per cycle of error into filter-state units (2^-48 per sample) per 2^-16 of error
def _rate_gain(hz_per_unit, fs):
    return hz_per_unit * (1 << (32 + STATE_FRACTION)) / fs / ERROR_ONE


def aiding_ratio(chips_per_cycle):
    return round(chips_per_cycle * (1 << AIDING_SHIFT)) & 0xFFFF


def pll_gains(bw_hz, dump_s, order=2, fll_bw_hz=0.0):
    t = dump_s
    if order == 2:
        wn = bw_hz / PLL2_BN_TO_WN
        k1, k2, k3 = PLL2_A2 * wn, wn * wn * t, 0.0
    else:
        wn = bw_hz / PLL3_BN_TO_WN
        k1, k2, k3 = PLL3_B3 * wn, PLL3_A3 * wn * wn * t, wn ** 3 * t * t
    f1 = f2 = 0.0
    if fll_bw_hz:
        # e_f is in cycles per dump, so e_f / T is the frequency error in Hz
        if order == 2:
            f1 = fll_bw_hz / FLL1_BN_TO_WN
        else:
            wf = fll_bw_hz / FLL2_BN_TO_WN
            f1, f2 = PLL2_A2 * wf, wf * wf * t
    return k1, k2, k3, f1, f2


def dll_gain(bw_hz, spacing):
    offset = (spacing + 1) / 16
    return DLL1_BN_TO_K * bw_hz * max(1.0 - offset, 1 / 16)


def loop_coefficients(pll_bw, dll_bw, dump_ms, spacing=15, order=2, fll_bw=0.0, fs=FS):
    gains = pll_gains(pll_bw, dump_ms * 1e-3, order, fll_bw)
    words = [coefficient_word(_rate_gain(g, fs)) for g in gains]
    words.append(coefficient_word(_rate_gain(dll_gain(dll_bw, spacing), fs)))
    return tuple(words)


# Discriminators, errors in cycles, cycles per dump and chips
def costas(i, q):
    if i == 0:
        return 0.0 if q == 0 else math.copysign(0.25, q)
    return math.atan(q / i) / (2 * math.pi)


def pll_error(i, q, pilot):
    return math.atan2(q, i) / (2 * math.pi) if pilot else costas(i, q)


def fll_error(previous, prompt, pilot):
    cross = previous.real * prompt.imag - previous.imag * prompt.real
    dot = previous.real * prompt.real + previous.imag * prompt.imag
    if pilot:
        return math.atan2(cross, dot) / (2 * math.pi)
    return costas(dot, cross)


def dll_error(early, late):
    e, l = abs(early), abs(late)
    return 0.0 if e + l == 0 else (e - l) / (e + l)


def to_units(error):
    return int(round(error * ERROR_ONE))


@dataclass
class LoopSettings:
    coefficients: tuple
    third_order: bool = False
    pilot: bool = False
    fll: bool = False
    cn0_window: int = 20
    phase_lock: int = 0
    code_lock: int = 0
    aiding: int = 0


@dataclass
class LoopChannel:
    settings: LoopSettings
    carrier_rate: int
    code_rate: int
    fs: float = FS
    v: int = 0
    a: int = 0
    previous: complex = None
    window: list = field(default_factory=list)
    cn0: float = 0.0
    phase_locked: bool = False
    code_locked: bool = False
    events: list = field(default_factory=list)

    def __post_init__(self):
        self.v = _signed(self.carrier_rate) << STATE_FRACTION
        self.carrier_start = _signed(self.carrier_rate)
        self.code_start = self.code_rate

    def step(self, dump):
        if dump.short:
            return None
        s = self.settings
        k1, k2, k3, f1, f2, d1 = s.coefficients
        prompt = dump.tap("prompt")
        e_p = to_units(pll_error(prompt.real, prompt.imag, s.pilot))
        e_f = 0
        if s.fll and self.previous is not None:
            e_f = to_units(fll_error(self.previous, prompt, s.pilot))
        e_c = to_units(dll_error(dump.tap("early"), dump.tap("late")))
        self.previous = prompt

        # Update the filter states
        if s.third_order:
            self.a += apply_coefficient(k3, e_p) + (apply_coefficient(f2, e_f) if s.fll else 0)
        self.v += self.a + apply_coefficient(k2, e_p) + (apply_coefficient(f1, e_f) if s.fll else 0)
        carrier = _round_state(self.v + apply_coefficient(k1, e_p))
        aid = _round_state((carrier - self.carrier_start) * s.aiding, AIDING_SHIFT)
        code = (self.code_start + aid + _round_state(apply_coefficient(d1, e_c))) & M32
        carrier &= M32
        self._monitor(prompt, dump.samples / self.fs)
        self.carrier_rate, self.code_rate = carrier, code
        return carrier, code

    # Estimate C/N0 and lock over each window
    def _monitor(self, prompt, dump_s):
        self.window.append(prompt)
        if len(self.window) < self.settings.cn0_window:
            return
        n = len(self.window)
        total = sum(self.window)
        wide = sum(abs(p) ** 2 for p in self.window)
        narrow = abs(total) ** 2
        ratio = narrow / wide if wide else 0.0
        if n > 1 and 1.0 < ratio < n:
            self.cn0 = 10 * math.log10((ratio - 1) / (dump_s * (n - ratio)))
        cos2 = sum(p.real ** 2 - p.imag ** 2 for p in self.window) / wide if wide else 0.0
        phase = cos2 > self.settings.phase_lock / 256
        code = ratio > self.settings.code_lock / 16
        if (phase, code) != (self.phase_locked, self.code_locked):
            self.events.append((phase, code))
        self.phase_locked, self.code_locked = phase, code
        self.window = []


def _signed(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


def thermal_jitter_cycles(cn0_dbhz, bw_hz, dump_s):
    cn0 = 10 ** (cn0_dbhz / 10)
    return math.sqrt(bw_hz / cn0 * (1 + 1 / (2 * dump_s * cn0))) / (2 * math.pi)
