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


# Fixed point of the engine
CORDIC_ITERATIONS = 18
CORDIC_ANGLES = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
                 2608, 1304, 652, 326, 163, 81, 41, 20)
CORDIC_W = 34
FILTER_W = 48
LOG_TABLE = (0, 23, 45, 68, 90, 111, 132, 153, 174, 194, 214, 234, 254, 273, 292, 311,
             330, 348, 366, 384, 402, 419, 436, 454, 470, 487, 504, 520, 536, 552, 568, 584,
             599, 614, 629, 644, 659, 674, 689, 703, 717, 731, 745, 759, 773, 787, 800, 813,
             827, 840, 853, 866, 879, 891, 904, 916, 929, 941, 953, 965, 977, 989, 1001, 1012)
CN0_SCALE = 49321
CN0_OFFSET = 19487
PROMPT_BITS = 12


def _wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _saturate(value, low, high):
    return max(low, min(high, value))


def cordic_vector(i, q):
    """Circular vectoring of (I, Q): magnitude x (gain about 26.35) and angle z in 2^-24 cycles."""
    x, y = 16 * int(i), 16 * int(q)
    z = 0
    if x < 0:
        x, y = -x, -y
        z = (1 << 23) if q >= 0 else -(1 << 23)
    for k in range(CORDIC_ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> k), y - (x >> k), z + CORDIC_ANGLES[k]
        else:
            x, y, z = x - (y >> k), y + (x >> k), z - CORDIC_ANGLES[k]
        x, y = _wrap(x, CORDIC_W), _wrap(y, CORDIC_W)
    return x, z


def cordic_divide(y, x):
    """Linear vectoring of y / x for x > 0, quotient in 2^-24."""
    z = 0
    for k in range(CORDIC_ITERATIONS):
        if y >= 0:
            y, z = y - (x >> k), z + (1 << (24 - k))
        else:
            y, z = y + (x >> k), z - (1 << (24 - k))
        y = _wrap(y, CORDIC_W)
    return z


def prompt_angle(i, q):
    if i == 0 and q == 0:
        return 0
    return _wrap((cordic_vector(i, q)[1] + 128) >> 8, 16)


def fold(w):
    if w >= 16384:
        return w - 32768
    if w < -16384:
        return w + 32768
    return w


def code_error(early, late):
    m_e = cordic_vector(int(early.real), int(early.imag))[0] >> 1
    m_l = cordic_vector(int(late.real), int(late.imag))[0] >> 1
    if m_e + m_l == 0:
        return 0
    return (cordic_divide(m_e - m_l, m_e + m_l) + 128) >> 8


def log_code(x):
    """LG(x): 1024 floor(log2 x) plus the table entry of the six bits below the leading one."""
    if x < 1:
        return 0
    p = x.bit_length() - 1
    f = ((x << 6) >> p) & 63
    return 1024 * p + LOG_TABLE[f]


def cn0_code(num, den, samples, known):
    if num <= 0 or not known:
        return 0
    if den <= 0:
        return 0xFFFF
    d = log_code(num) - log_code(den) - log_code(samples)
    return _saturate(((d * CN0_SCALE + (1 << 15)) >> 16) + CN0_OFFSET, 0, 0xFFFF)


@dataclass
class LoopChannel:
    """One channel of the engine from its START, with an active settings set."""

    settings: LoopSettings
    carrier_rate: int
    code_rate: int
    fs: float = FS
    enabled: bool = True
    phase_locked: bool = False
    code_locked: bool = False
    cn0_word: int = 0
    events: list = field(default_factory=list)

    def __post_init__(self):
        self.carrier_reference = _signed(self.carrier_rate)
        self.code_base = self.code_rate & M32
        self.carrier_rate = self.carrier_reference & M32
        self.code_rate = self.code_base
        self.v = _wrap(self.carrier_reference << STATE_FRACTION, FILTER_W)
        self.a = 0
        self.theta_prev = None
        self.boundary = None
        self.b_prev = 0
        self._clear_window()

    @property
    def cn0(self):
        return self.cn0_word / 256

    def _clear_window(self):
        self.count = 0
        self.shift = 0
        self.b_max = 0
        self.s_i = self.s_q = self.w = self.x = 0

    # A settings change keeps the filter, the window and the previous prompt
    def apply_settings(self, settings, enabled=True):
        self.settings = settings
        self.enabled = enabled
        if not enabled:
            self.theta_prev = None

    def reseed(self, carrier_rate=None, code_rate=None):
        """Continue from commanded rates: a rate not commanded keeps the last one computed."""
        if carrier_rate is not None:
            self.carrier_reference = _signed(carrier_rate)
            self.v = _wrap(self.carrier_reference << STATE_FRACTION, FILTER_W)
        else:
            self.carrier_reference = _signed(self.carrier_rate)
        self.code_base = (self.code_rate if code_rate is None else code_rate) & M32
        self.carrier_rate = self.carrier_reference & M32
        self.code_rate = self.code_base
        self.theta_prev = None

    def step(self, dump):
        """Process one dump of the channel; return the rate write or None."""
        boundary = getattr(dump, "boundary_count", None)
        if boundary is None:
            boundary = (self.boundary or 0) + dump.samples
        previous, self.boundary = self.boundary, boundary
        if dump.short or not self.enabled or self.settings.coefficients is None:
            self.theta_prev = None
            return None
        s = self.settings
        k1, k2, k3, f1, f2, d1 = s.coefficients
        prompt = dump.tap("prompt")
        i_p, q_p = int(prompt.real), int(prompt.imag)

        # Discriminators
        theta = prompt_angle(i_p, q_p)
        e_p = theta if s.pilot else fold(theta)
        e_f = 0
        if s.fll and self.theta_prev is not None:
            d = _wrap(theta - self.theta_prev, 16)
            e_f = d if s.pilot else fold(d)
        self.theta_prev = theta
        e_c = code_error(dump.tap("early"), dump.tap("late"))

        # Filter
        if s.third_order:
            self.a = _wrap(self.a + apply_coefficient(k3, e_p)
                           + (apply_coefficient(f2, e_f) if s.fll else 0), FILTER_W)
        self.v = _wrap(self.v + self.a + apply_coefficient(k2, e_p)
                       + (apply_coefficient(f1, e_f) if s.fll else 0), FILTER_W)
        carrier = _wrap((self.v + apply_coefficient(k1, e_p) + (1 << 15)) >> 16, 32)
        aid = ((carrier - self.carrier_reference) * (s.aiding & 0xFFFF) + (1 << 19)) >> 20
        code = (self.code_base + aid + ((apply_coefficient(d1, e_c) + (1 << 15)) >> 16)) & M32
        self._monitor(i_p, q_p, previous, boundary, dump)
        self.carrier_rate, self.code_rate = carrier & M32, code
        return self.carrier_rate, self.code_rate

    # Estimate C/N0 and lock over each window
    def _monitor(self, i_p, q_p, previous, boundary, dump):
        s = self.settings
        b = max(abs(i_p).bit_length(), abs(q_p).bit_length())
        if self.count == 0:
            self.shift = max(0, max(b, self.b_prev) - PROMPT_BITS)
        self.b_max = max(self.b_max, b)
        i_s = _saturate(i_p >> self.shift, -32768, 32767)
        q_s = _saturate(q_p >> self.shift, -32768, 32767)
        if s.pilot:
            self.s_i += i_s
            self.s_q += q_s
        else:
            self.s_i += abs(i_s)
            self.s_q += -q_s if i_s < 0 else q_s
        self.w += i_s * i_s + q_s * q_s
        self.x += i_s * i_s - q_s * q_s
        self.count += 1
        m = s.cn0_window or 1
        if self.count < m:
            return
        power = self.s_i ** 2 + self.s_q ** 2
        samples = (boundary - previous) & M32 if previous is not None else 0
        self.cn0_word = cn0_code(power - self.w, m * self.w - power, samples,
                                 previous is not None)
        phase = 256 * self.x > s.phase_lock * self.w
        code = 16 * power > s.code_lock * self.w
        if (phase, code) != (self.phase_locked, self.code_locked):
            self.events.append((phase, code))
        self.phase_locked, self.code_locked = phase, code
        self.b_prev = self.b_max
        self._clear_window()


def _signed(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


def thermal_jitter_cycles(cn0_dbhz, bw_hz, dump_s):
    cn0 = 10 ** (cn0_dbhz / 10)
    return math.sqrt(bw_hz / cn0 * (1 + 1 / (2 * dump_s * cn0))) / (2 * math.pi)
