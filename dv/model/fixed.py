"""Integer operators of the numerics document, on numpy int64 arrays."""

import numpy as np

EXP_EMPTY = -128


def as_int(x):
    return np.asarray(x, dtype=np.int64)


def floor_shift(x, s):
    """floor(x / 2^s); a left shift for s <= 0."""
    x = as_int(x)
    s = as_int(s)
    right = np.minimum(np.maximum(s, 0), 63)
    left = np.maximum(-s, 0)
    return np.where(s >= 0, x >> right, x << left)


def round_shift(x, s):
    """floor((x + 2^(s-1)) / 2^s) for s > 0, x for s = 0, an exact left shift for s < 0."""
    x = as_int(x)
    s = as_int(s)
    right = np.minimum(np.maximum(s, 1), 63)
    half = np.int64(1) << (right - 1)
    rounded = (x + half) >> right
    left = np.maximum(-s, 0)
    return np.where(s > 0, rounded, x << left)


def sat(x, bits):
    x = as_int(x)
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(x, low, high)


def saturates(x, bits):
    x = as_int(x)
    return (x < -(1 << (bits - 1))) | (x > (1 << (bits - 1)) - 1)


def bitlen(x):
    """Smallest b >= 0 with x < 2^b, for x >= 0."""
    x = as_int(x)
    if np.any(x < 0):
        raise ValueError("bitlen of a negative value")
    _, exponent = np.frexp(x.astype(np.float64))
    exponent = exponent.astype(np.int64)
    # Correct the float rounding just below a power of two
    over = (exponent > 0) & ((np.int64(1) << np.maximum(exponent - 1, 0)) > x)
    exponent = exponent - over
    return np.where(x == 0, 0, exponent)


def mag(re, im):
    return np.maximum(np.abs(as_int(re)), np.abs(as_int(im)))


def cmul(a_re, a_im, b_re, b_im):
    """Exact complex product."""
    a_re, a_im, b_re, b_im = map(as_int, (a_re, a_im, b_re, b_im))
    return a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re


def cmul_conj(a_re, a_im, b_re, b_im):
    """Exact conj(a) * b."""
    a_re, a_im, b_re, b_im = map(as_int, (a_re, a_im, b_re, b_im))
    return a_re * b_re + a_im * b_im, a_re * b_im - a_im * b_re


def exp_limit(e):
    return np.clip(as_int(e), -128, 127)


def to_unsigned(x, bits):
    return as_int(x) & ((1 << bits) - 1)


def to_signed(x, bits):
    x = as_int(x) & ((1 << bits) - 1)
    return np.where(x >= (1 << (bits - 1)), x - (1 << bits), x)
