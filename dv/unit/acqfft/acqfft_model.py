"""Bit-exact model of the acquisition transform, written from its arithmetic in the specification."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import acq  # noqa: E402

POINTS = acq.POINTS
LOG_POINTS = acq.LOG2_POINTS
WORD_BITS = acq.WORD_BITS
OPEN_EXPONENT = acq.OPEN_EXPONENT
OPEN_BOUND = acq.OPEN_BOUND
twiddle = acq.twiddle
bit_reverse = acq.bit_reverse
smallest_bounds = acq.smallest_bounds
REVERSED = bit_reverse(np.arange(POINTS))


def _check_width(word_width):
    if word_width != WORD_BITS:
        raise ValueError(f"the specification defines {WORD_BITS}-bit words, not {word_width}")


def transform(re, im, inverse, word_width=WORD_BITS, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """Output (re, im) in output order and the exponent, for one frame in input order with the
    exponent and part bound given at its position 0."""
    _check_width(word_width)
    return acq.transform(re, im, inverse, exponent, bound)


def transform_flagged(re, im, inverse, word_width=WORD_BITS, exponent=OPEN_EXPONENT,
                      bound=OPEN_BOUND):
    """transform() and out_saturated_o of the frame."""
    _check_width(word_width)
    return acq.transform_flagged(re, im, inverse, exponent, bound)


def saturated(re, im, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """out_saturated_o: the frame breaks its sum bound or its part bound."""
    return acq.bounds_broken(re, im, exponent, bound)


def clipped(re, im, inverse, exponent=OPEN_EXPONENT, bound=OPEN_BOUND):
    """Whether any value of the frame actually saturated on its way through the stages."""
    return acq.transform_traced(re, im, inverse, exponent, bound)[3]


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
