"""Bit-exact model of the acquisition transform, written from its arithmetic in the specification."""

import numpy as np

POINTS = 8192
LOG_POINTS = 13
FRACTION_BITS = 6
TWIDDLE_SHIFT = 14
OCTANT = POINTS // 8


def octant_table():
    """Cosine and sine of the first octant, scaled by 2^14 and rounded half away from zero."""
    angle = 2.0 * np.pi * np.arange(OCTANT + 1) / POINTS
    scale = float(1 << TWIDDLE_SHIFT)

    def rounded(values):
        return (np.sign(values) * np.floor(np.abs(values) * scale + 0.5)).astype(np.int64)

    return rounded(np.cos(angle)), rounded(np.sin(angle))


COS_OCTANT, SIN_OCTANT = octant_table()


def twiddle(m):
    """Cosine and sine of 2 pi m / 8192 from the octant table, for an array of m."""
    m = np.asarray(m, dtype=np.int64) % POINTS
    octant = m >> 10
    r = m & (OCTANT - 1)
    mirror = OCTANT - r
    cos = np.select(
        [octant % 4 == 0, octant % 4 == 1, octant % 4 == 2, octant % 4 == 3],
        [COS_OCTANT[r], SIN_OCTANT[mirror], -SIN_OCTANT[r], -COS_OCTANT[mirror]])
    sin = np.select(
        [octant % 4 == 0, octant % 4 == 1, octant % 4 == 2, octant % 4 == 3],
        [SIN_OCTANT[r], COS_OCTANT[mirror], COS_OCTANT[r], SIN_OCTANT[mirror]])
    negate = np.where(octant >= 4, -1, 1)
    return cos * negate, sin * negate


def stage_bit(stage, inverse):
    """Position bit that stage s (1 to 13) combines."""
    return stage - 1 if inverse else LOG_POINTS - stage


def twiddle_exponent(stage, positions, inverse):
    """Exponent m of the rotation after even stage s, for each stream position."""
    pair = stage // 2
    bit = lambda b: (positions >> b) & 1
    if inverse:
        low = positions & ((1 << (2 * pair)) - 1)
        if pair == 6:
            return low * bit(12)
        return (low * (2 * bit(2 * pair) + bit(2 * pair + 1))) << (11 - 2 * pair)
    low = positions & ((1 << (13 - 2 * pair)) - 1)
    return (low * (bit(14 - 2 * pair) + 2 * bit(13 - 2 * pair))) << (2 * pair - 2)


def block_exponent(word_width, re, im):
    """Frame exponent from the sum of |re| + |im| over the input frame."""
    total = int(np.sum(np.abs(re)) + np.sum(np.abs(im)))
    return max(0, total.bit_length() - (word_width - 1))


def transform(re, im, inverse, word_width=18):
    """Return output (re, im) in output order and the exponent for one input frame in input order."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    assert re.shape == (POINTS,) and im.shape == (POINTS,)
    exponent = block_exponent(word_width, re, im)
    positions = np.arange(POINTS, dtype=np.int64)
    fraction = 0

    for stage in range(1, LOG_POINTS + 1):
        b = stage_bit(stage, inverse)

        # Rotate the lower inputs of the second butterfly of a pair by -j (forward) or +j
        if stage % 2 == 0:
            previous = stage_bit(stage - 1, inverse)
            rotate = (((positions >> previous) & 1) == 1) & (((positions >> b) & 1) == 1)
            if inverse:
                re, im = np.where(rotate, -im, re), np.where(rotate, re, im)
            else:
                re, im = np.where(rotate, im, re), np.where(rotate, -re, im)

        # Butterfly on positions t and t + 2^b
        top = ((positions >> b) & 1) == 0
        partner = positions ^ (1 << b)
        new_re = np.where(top, re + re[partner], re[partner] - re)
        new_im = np.where(top, im + im[partner], im[partner] - im)
        re, im = new_re, new_im

        # Multiply by the twiddle after every even stage and round to the fraction bits
        if stage % 2 == 0 and stage < LOG_POINTS:
            cos, sin = twiddle(twiddle_exponent(stage, positions, inverse))
            w_im = sin if inverse else -sin
            shift = TWIDDLE_SHIFT + fraction - FRACTION_BITS
            half = 1 << (shift - 1)
            re, im = ((re * cos - im * w_im + half) >> shift,
                      (re * w_im + im * cos + half) >> shift)
            fraction = FRACTION_BITS

    # Scale by the frame exponent, round and saturate to the output word
    shift = exponent + fraction
    limit = 1 << (word_width - 1)
    out_re = np.clip((re + (1 << (shift - 1))) >> shift, -limit, limit - 1)
    out_im = np.clip((im + (1 << (shift - 1))) >> shift, -limit, limit - 1)
    return out_re, out_im, exponent


def bit_reverse(values):
    values = np.asarray(values)
    result = np.zeros_like(values)
    for b in range(LOG_POINTS):
        result |= ((values >> b) & 1) << (LOG_POINTS - 1 - b)
    return result


REVERSED = bit_reverse(np.arange(POINTS))


def reference(re, im, inverse):
    """NumPy's transform in the unit's output order, for a frame given in its input order."""
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    if inverse:
        return np.fft.ifft(x[REVERSED]) * POINTS
    return np.fft.fft(x)[REVERSED]


def snr_db(out_re, out_im, exponent, expected):
    got = (np.asarray(out_re, dtype=np.float64) + 1j * np.asarray(out_im, dtype=np.float64))
    got *= 2.0**exponent
    error = np.sum(np.abs(got - expected) ** 2)
    signal = np.sum(np.abs(expected) ** 2)
    if error == 0:
        return float("inf")
    return 10.0 * np.log10(signal / error)
