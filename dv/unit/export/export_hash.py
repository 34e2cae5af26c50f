"""Synthetic H RAM contents, exponents, corrections and calibration words.

The testbench's behavioural slices and correction port compute the same
functions in SystemVerilog, so the reference needs no copy of the stimulus.
"""

MASK = 0xFFFFFFFF
UNWRITTEN = 0xFFFF
COR_UNITY = 0x00000_04000


def mix(value):
    value &= MASK
    value ^= value >> 16
    value = (value * 0x7FEB352D) & MASK
    value ^= value >> 15
    value = (value * 0x846CA68B) & MASK
    value ^= value >> 16
    return value


def key(a, b, c, d, e):
    return mix(a * 0x9E3779B1 + b * 0x85EBCA77 + c * 0xC2B2AE3D + d * 0x27D4EB2F + e * 0x165667B1)


def h_word(uid, prb, slice_index, word, lane):
    """32-bit coefficient, I in the low half."""
    return key(uid, prb, slice_index, word, lane)


def h_exp(uid, prb, slice_index):
    """int8 PRB exponent of a slice, with a few values at the top of the range."""
    value = key(uid, prb, slice_index, 99, 7)
    pick = value % 53
    if pick == 0:
        return 127
    if pick == 1:
        return 126
    if pick == 2:
        return -128
    return value % 41 - 20


def correction(buf, gen, subband, antenna):
    """40-bit correction, I in the low 20 bits; generation 0 is the reset value 1.0."""
    if gen == 0:
        return COR_UNITY
    high = key(0x1000 + buf, gen, subband, antenna, 4) & 0xFF
    return (high << 32) | key(0x1000 + buf, gen, subband, antenna, 3)


def cal_word(buf, slice_index, word, lane):
    return key(0x2000 + buf, slice_index, word, lane, 5)
